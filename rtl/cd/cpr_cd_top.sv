// Alterf-CPR chromatic-dispersion compensator
//
// Each accepted beat of M X and M Y samples becomes one overlap-save block per polarization, made of the
// last P samples of the previous beat and the M new ones. The block is transformed, multiplied bin by bin
// by the active coefficient bank and transformed back, and the last M outputs leave a fixed number of
// advancing cycles later. Software fills a shadow bank directly or through the chirp generator, and APPLY
// copies it into the active bank at the pipeline slot that the command tags, beat or bubble.
module cpr_cd_top #(
    parameter cpr_cd_pkg::cpr_cd_cfg_t CFG = cpr_cd_pkg::CPR_CD_CFG_DEFAULT,
    parameter type beat_t = cpr_cd_beat_pkg::beat_t,
    parameter type apb_req_t = cpr_cd_beat_pkg::apb_req_t,
    parameter type apb_resp_t = cpr_cd_beat_pkg::apb_resp_t
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    // input samples
    input  logic      in_valid_i,
    output logic      in_ready_o,
    input  beat_t     in_beat_i,
    // compensated samples
    output logic      out_valid_o,
    input  logic      out_ready_i,
    output beat_t     out_beat_o,
    // registers
    input  apb_req_t  apb_req_i,
    output apb_resp_t apb_resp_o
);

  import cpr_cd_pkg::*;

  localparam int unsigned Samples = CFG.samples;
  localparam int unsigned Points = CFG.points;
  localparam int unsigned SpecWidth = fft_out_width(Points, 1'b0);
  localparam int unsigned ProductWidth = fft_width(Points, 1'b1, 0);
  localparam int unsigned TimeWidth = fft_out_width(Points, 1'b1);

  typedef enum int unsigned {
    UnitIngress,
    UnitFftX,
    UnitFftY,
    UnitMult,
    UnitIfftX,
    UnitIfftY,
    UnitOutput,
    UnitCount
  } unit_e;

  logic rst_n;
  logic in_ready;
  logic out_valid;
  apb_resp_t apb_resp;

  logic stall_request;
  logic [UnitCount-1:0] stall_q;
  logic [UnitCount-1:0] advance;

  settings_t settings;
  logic apply;
  logic generate_start;
  logic coef_write;
  logic [$clog2(Points)-1:0] coef_index;
  cplx_coef_t coef_wdata;
  cplx_coef_t [Points-1:0] shadow;
  cplx_coef_t [Points-1:0] active;
  logic busy;
  logic pending;
  logic apply_tag;
  logic load;

  logic accept;
  logic started;
  logic [CountWidth-1:0] beat_count;

  info_t ingress_info;
  cplx8_t [Points-1:0] block_x;
  cplx8_t [Points-1:0] block_y;

  info_t spec_info_x;
  info_t spec_info_y;
  logic [Points-1:0][2*SpecWidth-1:0] spec_x;
  logic [Points-1:0][2*SpecWidth-1:0] spec_y;

  info_t mult_info;
  logic [Points-1:0][2*ProductWidth-1:0] product_x;
  logic [Points-1:0][2*ProductWidth-1:0] product_y;

  info_t time_info_x;
  info_t time_info_y;
  logic [Samples-1:0][2*TimeWidth-1:0] time_x;
  logic [Samples-1:0][2*TimeWidth-1:0] time_y;

  logic saturated_valid;
  logic [$clog2(4*Samples+1)-1:0] saturated_count;

  // Reset
  cpr_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Port gating
  // rst_ni also clears the handshake and APB outputs directly, so that its assertion reaches the ports on a
  // short timed path instead of through the synchronizer and the reset tree, and the neighbours see the
  // reset at the next clock edge.
  assign in_ready_o  = in_ready && rst_ni;
  assign out_valid_o = out_valid && rst_ni;
  assign apb_resp_o  = rst_ni ? apb_resp : '0;

  // Stall, one register per unit to keep each fanout tree short
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      stall_q <= '1;
    end else begin
      stall_q <= {UnitCount{stall_request}};
    end
  end

  assign advance = ~stall_q;

  // Registers and monitors
  cpr_cd_regs #(
      .CFG(CFG),
      .beat_t(beat_t),
      .apb_req_t(apb_req_t),
      .apb_resp_t(apb_resp_t)
  ) u_regs (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .apb_req_i(apb_req_i),
      .apb_resp_o(apb_resp),
      .settings_o(settings),
      .apply_o(apply),
      .generate_o(generate_start),
      .coef_write_o(coef_write),
      .coef_index_o(coef_index),
      .coef_wdata_o(coef_wdata),
      .shadow_i(shadow),
      .active_i(active),
      .busy_i(busy),
      .pending_i(pending),
      .accept_i(accept),
      .in_beat_i(in_beat_i),
      .started_i(started),
      .beat_count_i(beat_count),
      .saturated_valid_i(saturated_valid),
      .saturated_count_i(saturated_count)
  );

  // Shadow bank, chirp generator and APPLY
  cpr_cd_coef #(
      .CFG(CFG)
  ) u_coef (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .advance_i(advance[UnitIngress]),
      .settings_i(settings),
      .apply_i(apply),
      .generate_i(generate_start),
      .coef_write_i(coef_write),
      .coef_index_i(coef_index),
      .coef_wdata_i(coef_wdata),
      .load_i(load),
      .shadow_o(shadow),
      .busy_o(busy),
      .pending_o(pending),
      .apply_tag_o(apply_tag)
  );

  // Input register and overlap-save history
  cpr_cd_ingress #(
      .CFG(CFG),
      .beat_t(beat_t)
  ) u_ingress (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .advance_i(advance[UnitIngress]),
      .in_valid_i(in_valid_i),
      .in_ready_o(in_ready),
      .in_beat_i(in_beat_i),
      .apply_tag_i(apply_tag),
      .accept_o(accept),
      .started_o(started),
      .beat_count_o(beat_count),
      .info_o(ingress_info),
      .block_x_o(block_x),
      .block_y_o(block_y)
  );

  // Forward transforms
  cpr_cd_fft #(
      .Points(Points),
      .Kept(Points),
      .Inverse(1'b0)
  ) u_fft_x (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .advance_i(advance[UnitFftX]),
      .info_i(ingress_info),
      .data_i(block_x),
      .info_o(spec_info_x),
      .data_o(spec_x)
  );

  cpr_cd_fft #(
      .Points(Points),
      .Kept(Points),
      .Inverse(1'b0)
  ) u_fft_y (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .advance_i(advance[UnitFftY]),
      .info_i(ingress_info),
      .data_i(block_y),
      .info_o(spec_info_y),
      .data_o(spec_y)
  );

  // Spectral multiply and active bank
  cpr_cd_mult #(
      .CFG(CFG)
  ) u_mult (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .advance_i(advance[UnitMult]),
      .info_i(spec_info_x),
      .spec_x_i(spec_x),
      .spec_y_i(spec_y),
      .shadow_i(shadow),
      .info_o(mult_info),
      .product_x_o(product_x),
      .product_y_o(product_y),
      .active_o(active),
      .load_o(load)
  );

  // Inverse transforms, pruned to the kept outputs
  cpr_cd_fft #(
      .Points(Points),
      .Kept(Samples),
      .Inverse(1'b1)
  ) u_ifft_x (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .advance_i(advance[UnitIfftX]),
      .info_i(mult_info),
      .data_i(product_x),
      .info_o(time_info_x),
      .data_o(time_x)
  );

  cpr_cd_fft #(
      .Points(Points),
      .Kept(Samples),
      .Inverse(1'b1)
  ) u_ifft_y (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .advance_i(advance[UnitIfftY]),
      .info_i(mult_info),
      .data_i(product_y),
      .info_o(time_info_y),
      .data_o(time_y)
  );

  // Rounding, saturation and output buffer
  cpr_cd_output #(
      .CFG(CFG),
      .beat_t(beat_t)
  ) u_output (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .advance_i(advance[UnitOutput]),
      .info_i(time_info_x),
      .time_x_i(time_x),
      .time_y_i(time_y),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_beat_o(out_beat_o),
      .stall_request_o(stall_request),
      .saturated_valid_o(saturated_valid),
      .saturated_count_o(saturated_count)
  );

  // Configuration
  if (!cfg_valid(CFG)) begin : g_config_check
    $error("cpr_cd_top: the configuration must be N = 128 or 32 with P = N/4 and M = N - P");
  end

  // Assertions
`ifndef SYNTHESIS
  a_ready_only_when_advancing :
  assert property (@(posedge clk_i) disable iff (!rst_n) in_ready_o |-> advance[UnitIngress]);
  a_stall_copies_agree :
  assert property (@(posedge clk_i) disable iff (!rst_n) stall_q == {UnitCount{stall_q[0]}});
  a_polarizations_in_step :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      spec_info_x == spec_info_y && time_info_x == time_info_y);
  a_latency_within_limit :
  assert property (@(posedge clk_i) latency(CFG) <= 24);
`endif

endmodule
