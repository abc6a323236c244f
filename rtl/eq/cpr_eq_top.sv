// Alterf-CPR butterfly equalizer
//
// The equalizer takes up to one beat a cycle of 2 LANES X and 2 LANES Y samples at two samples per symbol,
// filters them with four complex FIRs of TAPS taps and hands LANES symbols per polarization on a fixed
// Latency cycles later, counting the cycles in which the pipeline advances. Beside the stream, a subset of
// the outputs drives the carrier tracker, the CMA or DD error and the gradient correlator, and the tap bank
// applies one update per accumulation window at a fixed beat after the window ends. The whole pipeline
// advances together and stops only while the output buffer is full.
module cpr_eq_top #(
    parameter cpr_eq_pkg::cpr_eq_cfg_t CFG = cpr_eq_pkg::CPR_EQ_CFG_DEFAULT,
    parameter type in_beat_t = cpr_eq_beat_pkg::in_beat_t,
    parameter type out_beat_t = cpr_eq_beat_pkg::out_beat_t,
    parameter type apb_req_t = cpr_eq_beat_pkg::apb_req_t,
    parameter type apb_resp_t = cpr_eq_beat_pkg::apb_resp_t
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    // sample stream
    input  logic      in_valid_i,
    output logic      in_ready_o,
    input  in_beat_t  in_beat_i,
    // symbol stream
    output logic      out_valid_o,
    input  logic      out_ready_i,
    output out_beat_t out_beat_o,
    // registers
    input  apb_req_t  apb_req_i,
    output apb_resp_t apb_resp_o
);

  import cpr_eq_pkg::*;

  localparam int unsigned Lanes = CFG.lanes;
  localparam int unsigned Taps = CFG.taps;
  localparam int unsigned WindowSamples = 2 * Lanes + Taps - 2;
  localparam int unsigned SubsetLanes = 2 * subset_pairs(Lanes);
  localparam int unsigned TapIndexWidth = $clog2(Filters * Taps);

  typedef enum int unsigned {
    UnitIngress,
    UnitFir,
    UnitOutput,
    UnitError,
    UnitGrad,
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
  window_settings_t window;
  logic auto_restart;
  logic accept;
  logic accept_last;
  logic accept_report;
  logic started;
  logic [BeatCountWidth-1:0] beat_count;

  info_t ingress_info;
  cplx8_t [WindowSamples-1:0] ingress_x;
  cplx8_t [WindowSamples-1:0] ingress_y;

  cplx_tap_t [Filters-1:0][Taps-1:0] taps;
  info_t fir_info;
  cplx_full_t [Lanes-1:0] fir_x;
  cplx_full_t [Lanes-1:0] fir_y;
  cplx_full_t [SubsetLanes-1:0] subset_x;
  cplx_full_t [SubsetLanes-1:0] subset_y;

  info_t error_info;
  cplx_error_t [SubsetLanes-1:0] error_x;
  cplx_error_t [SubsetLanes-1:0] error_y;
  cplx8_t [SubsetLanes-1:0] error_out_x;
  cplx8_t [SubsetLanes-1:0] error_out_y;
  angle_t theta_diff;
  angle_t omega;

  logic result_valid;
  window_result_t result;
  cplx_grad_t [Filters-1:0][Taps-1:0] grad;

  logic tap_reset;
  logic [TapIndexWidth-1:0] tap_index;
  logic tap_write_re;
  logic tap_write_im;
  acc_t tap_wdata;
  cplx_acc_t tap_rdata;
  logic pending;
  logic report_valid;
  report_t report;
  logic moved;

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
  cpr_eq_regs #(
      .CFG(CFG),
      .apb_req_t(apb_req_t),
      .apb_resp_t(apb_resp_t)
  ) u_regs (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .apb_req_i(apb_req_i),
      .apb_resp_o(apb_resp),
      .settings_o(settings),
      .tap_reset_o(tap_reset),
      .tap_index_o(tap_index),
      .tap_write_re_o(tap_write_re),
      .tap_write_im_o(tap_write_im),
      .tap_wdata_o(tap_wdata),
      .tap_rdata_i(tap_rdata),
      .window_i(window),
      .pending_i(pending),
      .started_i(started),
      .beat_count_i(beat_count),
      .report_valid_i(report_valid),
      .report_i(report)
  );

  // Ingress, history and window tags
  cpr_eq_ingress #(
      .CFG(CFG),
      .in_beat_t(in_beat_t)
  ) u_ingress (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .advance_i(advance[UnitIngress]),
      .in_valid_i(in_valid_i),
      .in_ready_o(in_ready),
      .in_beat_i(in_beat_i),
      .settings_i(settings),
      .auto_restart_i(auto_restart),
      .accept_o(accept),
      .accept_last_o(accept_last),
      .accept_report_o(accept_report),
      .window_o(window),
      .started_o(started),
      .beat_count_o(beat_count),
      .info_o(ingress_info),
      .x_o(ingress_x),
      .y_o(ingress_y)
  );

  // Butterfly FIR
  cpr_eq_fir #(
      .CFG(CFG)
  ) u_fir (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .advance_i(advance[UnitFir]),
      .info_i(ingress_info),
      .x_i(ingress_x),
      .y_i(ingress_y),
      .taps_i(taps),
      .info_o(fir_info),
      .x_o(fir_x),
      .y_o(fir_y)
  );

  // Rounding, saturation and output buffer
  cpr_eq_output #(
      .CFG(CFG),
      .out_beat_t(out_beat_t)
  ) u_output (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .advance_i(advance[UnitOutput]),
      .info_i(fir_info),
      .x_i(fir_x),
      .y_i(fir_y),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_beat_o(out_beat_o),
      .stall_request_o(stall_request)
  );

  // Adaptation subset
  for (genvar index = 0; index < SubsetLanes; index++) begin : g_subset
    assign subset_x[index] = fir_x[subset_lane(index)];
    assign subset_y[index] = fir_y[subset_lane(index)];
  end

  // Carrier tracker and error
  cpr_eq_error #(
      .CFG(CFG)
  ) u_error (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .advance_i(advance[UnitError]),
      .window_i(window),
      .info_i(fir_info),
      .x_i(subset_x),
      .y_i(subset_y),
      .info_o(error_info),
      .error_x_o(error_x),
      .error_y_o(error_y),
      .out_x_o(error_out_x),
      .out_y_o(error_out_y),
      .theta_diff_o(theta_diff),
      .omega_o(omega)
  );

  // Gradient correlator and window sums
  cpr_eq_grad #(
      .CFG(CFG)
  ) u_grad (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .advance_i(advance[UnitGrad]),
      .window_i(window),
      .samples_info_i(ingress_info),
      .x_i(ingress_x),
      .y_i(ingress_y),
      .info_i(error_info),
      .error_x_i(error_x),
      .error_y_i(error_y),
      .out_x_i(error_out_x),
      .out_y_i(error_out_y),
      .theta_diff_i(theta_diff),
      .omega_i(omega),
      .moved_i(moved),
      .result_valid_o(result_valid),
      .result_o(result),
      .grad_o(grad)
  );

  // Tap bank
  cpr_eq_taps #(
      .CFG(CFG)
  ) u_taps (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .accept_i(accept),
      .accept_last_i(accept_last),
      .accept_report_i(accept_report),
      .window_i(window),
      .result_valid_i(result_valid),
      .result_i(result),
      .grad_i(grad),
      .tap_reset_i(tap_reset),
      .tap_index_i(tap_index),
      .tap_write_re_i(tap_write_re),
      .tap_write_im_i(tap_write_im),
      .tap_wdata_i(tap_wdata),
      .tap_rdata_o(tap_rdata),
      .pending_o(pending),
      .taps_o(taps),
      .report_valid_o(report_valid),
      .report_o(report),
      .auto_restart_o(auto_restart),
      .moved_o(moved)
  );

  // Configuration
  if (!taps_valid(Taps)) begin : g_config_check
    $error("cpr_eq_top: taps must be 3, 7, 11 or 15");
  end

  // Assertions
`ifndef SYNTHESIS
  a_ready_only_when_advancing :
  assert property (@(posedge clk_i) disable iff (!rst_n) in_ready_o |-> advance[UnitIngress]);
  a_stall_copies_agree :
  assert property (@(posedge clk_i) disable iff (!rst_n) stall_q == {UnitCount{stall_q[0]}});
  a_latency_within_limit :
  assert property (@(posedge clk_i) Latency <= 12);
  a_update_formed_in_time :
  assert property (@(posedge clk_i)
      LatencyIngress + LatencyFir + LatencyError + LatencyGrad + LatencyForm <= CFG.k_update &&
      CFG.k_update < (1 << WindowLogMin));
`endif

endmodule
