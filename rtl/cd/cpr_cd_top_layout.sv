// Layout build of the dispersion compensator, 24 samples a beat and N = 32
module cpr_cd_top_layout (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // input samples
    input  logic                          in_valid_i,
    output logic                          in_ready_o,
    input  cpr_cd_beat_pkg::beat_layout_t in_beat_i,
    // compensated samples
    output logic                          out_valid_o,
    input  logic                          out_ready_i,
    output cpr_cd_beat_pkg::beat_layout_t out_beat_o,
    // registers
    input  cpr_cd_beat_pkg::apb_req_t     apb_req_i,
    output cpr_cd_beat_pkg::apb_resp_t    apb_resp_o
);

  cpr_cd_top #(
      .CFG(cpr_cd_pkg::CPR_CD_CFG_LAYOUT),
      .beat_t(cpr_cd_beat_pkg::beat_layout_t),
      .apb_req_t(cpr_cd_beat_pkg::apb_req_t),
      .apb_resp_t(cpr_cd_beat_pkg::apb_resp_t)
  ) u_top (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(in_valid_i),
      .in_ready_o(in_ready_o),
      .in_beat_i(in_beat_i),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_beat_o(out_beat_o),
      .apb_req_i(apb_req_i),
      .apb_resp_o(apb_resp_o)
  );

endmodule
