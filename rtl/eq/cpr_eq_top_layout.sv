// 12-lane build of the equalizer for lint and layout
module cpr_eq_top_layout (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // sample stream
    input  logic                              in_valid_i,
    output logic                              in_ready_o,
    input  cpr_eq_beat_pkg::in_beat_layout_t  in_beat_i,
    // symbol stream
    output logic                              out_valid_o,
    input  logic                              out_ready_i,
    output cpr_eq_beat_pkg::out_beat_layout_t out_beat_o,
    // registers
    input  cpr_eq_beat_pkg::apb_req_t         apb_req_i,
    output cpr_eq_beat_pkg::apb_resp_t        apb_resp_o
);

  cpr_eq_top #(
      .CFG(cpr_eq_pkg::CPR_EQ_CFG_LAYOUT),
      .in_beat_t(cpr_eq_beat_pkg::in_beat_layout_t),
      .out_beat_t(cpr_eq_beat_pkg::out_beat_layout_t),
      .apb_req_t(cpr_eq_beat_pkg::apb_req_t),
      .apb_resp_t(cpr_eq_beat_pkg::apb_resp_t)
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
