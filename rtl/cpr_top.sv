// Alterf-CPR carrier frequency and phase recovery engine
//
// Each cycle the engine takes one beat of LANES X and LANES Y symbols, removes the frequency offset,
// estimates the laser phase once for both polarizations with a look-ahead Wiener filter, resolves the
// quadrant at pilots and hands the derotated symbols and their decisions to the demapper Latency cycles
// later, counting the cycles in which the pipeline advances. The whole pipeline advances together and stops
// only while the output buffer is full.
module cpr_top #(
    parameter cpr_pkg::cpr_cfg_t CFG = cpr_pkg::CPR_CFG_DEFAULT,
    parameter type in_beat_t = cpr_beat_pkg::in_beat_t,
    parameter type out_beat_t = cpr_beat_pkg::out_beat_t,
    parameter type info_t = cpr_beat_pkg::info_t,
    parameter type apb_req_t = cpr_beat_pkg::apb_req_t,
    parameter type apb_resp_t = cpr_beat_pkg::apb_resp_t
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    // equalizer stream
    input  logic      in_valid_i,
    output logic      in_ready_o,
    input  in_beat_t  in_beat_i,
    // demapper stream
    output logic      out_valid_o,
    input  logic      out_ready_i,
    output out_beat_t out_beat_o,
    // registers
    input  apb_req_t  apb_req_i,
    output apb_resp_t apb_resp_o
);

  import cpr_pkg::*;

  localparam int unsigned Lanes = CFG.lanes;
  localparam int unsigned DelayToUnwrap = LatencyModrem + LatencyWiener;
  localparam int unsigned DelayToDerot = LatencyUnwrap;
  localparam int unsigned DelaySignal = LatencyWiener - FreqEstSignalDelay;

  typedef enum int unsigned {
    UnitIngress,
    UnitFreq,
    UnitModrem,
    UnitWiener,
    UnitUnwrap,
    UnitDerot,
    UnitDelay,
    UnitFreqEst,
    UnitCount
  } unit_e;

  typedef cplx8_t [Lanes-1:0] sample_beat_t;
  typedef cplx_symbol_t [Lanes-1:0] symbol_beat_t;
  typedef struct packed {
    symbol_beat_t x;
    symbol_beat_t y;
  } symbol_pair_t;

  logic rst_n;
  logic in_ready;
  logic out_valid;
  apb_resp_t apb_resp;
  out_beat_t out_beat;

  logic stall_request;
  logic [UnitCount-1:0] stall_q;
  logic [UnitCount-1:0] advance;

  settings_t settings;
  coef_t [Lanes-1:0] beta;
  logic apply_request;
  logic apply_tagged;
  logic apply_done;
  logic sync;
  logic signal_present;
  logic restart_request;
  logic restart_tagged;

  info_t ingress_info;
  sample_beat_t ingress_x;
  sample_beat_t ingress_y;

  info_t freq_info;
  symbol_beat_t freq_x;
  symbol_beat_t freq_y;

  info_t modrem_info;
  logic modrem_switch_next;
  cplx_term_t [Lanes-1:0] modrem_term;

  logic freq_update_valid;
  logic signed [UpdateWidth-1:0] freq_update;
  logic signed [DeltaWidth-1:0] freq_delta;
  logic freq_est_signal;
  logic unwrap_signal;

  info_t wiener_info;
  cplx_estimate_t [Lanes-1:0] wiener_estimate;

  info_t unwrap_info;
  theta_t [Lanes-1:0] unwrap_theta;
  quadrant_t [Lanes-1:0] unwrap_quadrant_x;
  quadrant_t [Lanes-1:0] unwrap_quadrant_y;
  logic unwrap_slip;
  logic unwrap_pilot_error_x;
  logic unwrap_pilot_error_y;
  logic [1:0] unwrap_slip_pilots;
  logic [2:0] unwrap_pilot_errors;
  logic [1:0] unwrap_judged_pilots;
  logic [ResidualWidth-1:0] unwrap_residual_num;
  logic [ResidualWidth-1:0] unwrap_residual_den;

  logic monitor_clear;
  logic [WindowWidth-1:0] mspe_window;
  logic mspe_window_write;
  logic monitor_beat;
  logic [MonitorCountWidth-1:0] slip_count;
  logic [MonitorCountWidth-1:0] pilot_error_count;
  logic [MonitorCountWidth-1:0] mspe_pilots;
  logic [MspeWidth-1:0] mspe_num;
  logic [MspeWidth-1:0] mspe_den;

  symbol_pair_t delay_in;
  symbol_pair_t delay_unwrap;
  symbol_pair_t delay_derot;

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

  always_comb begin
    out_beat_o = out_beat;
    if (!rst_ni) begin
      out_beat_o.slip = 1'b0;
      out_beat_o.pilot_error_y = 1'b0;
      out_beat_o.pilot_error_x = 1'b0;
      out_beat_o.pilot_mask = '0;
      out_beat_o.frame_start = '0;
    end
  end

  // Stall, one register per unit to keep each fanout tree short
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      stall_q <= '1;
    end else begin
      stall_q <= {UnitCount{stall_request}};
    end
  end

  assign advance = ~stall_q;

  // Registers
  cpr_regs #(
      .CFG(CFG),
      .apb_req_t(apb_req_t),
      .apb_resp_t(apb_resp_t)
  ) u_regs (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .apb_req_i(apb_req_i),
      .apb_resp_o(apb_resp),
      .settings_o(settings),
      .beta_o(beta),
      .apply_request_o(apply_request),
      .apply_tagged_i(apply_tagged),
      .apply_done_i(apply_done),
      .sync_i(sync),
      .signal_i(signal_present),
      .restart_request_o(restart_request),
      .restart_tagged_i(restart_tagged),
      .delta_i(freq_delta),
      .monitor_clear_o(monitor_clear),
      .mspe_window_o(mspe_window),
      .mspe_window_write_o(mspe_window_write),
      .slip_count_i(slip_count),
      .pilot_error_count_i(pilot_error_count),
      .mspe_num_i(mspe_num),
      .mspe_den_i(mspe_den),
      .mspe_pilots_i(mspe_pilots)
  );

  // Ingress, near tag and pilot slots
  cpr_ingress #(
      .CFG(CFG),
      .in_beat_t(in_beat_t),
      .info_t(info_t)
  ) u_ingress (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .advance_i(advance[UnitIngress]),
      .in_valid_i(in_valid_i),
      .in_ready_o(in_ready),
      .in_beat_i(in_beat_i),
      .settings_i(settings),
      .apply_request_i(apply_request),
      .apply_tagged_o(apply_tagged),
      .restart_request_i(restart_request),
      .restart_tagged_o(restart_tagged),
      .sync_o(sync),
      .info_o(ingress_info),
      .x_o(ingress_x),
      .y_o(ingress_y)
  );

  // Frequency derotator
  cpr_freq #(
      .CFG(CFG),
      .info_t(info_t)
  ) u_freq (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .advance_i(advance[UnitFreq]),
      .settings_i(settings),
      .update_valid_i(freq_update_valid),
      .update_i(freq_update),
      .info_i(ingress_info),
      .x_i(ingress_x),
      .y_i(ingress_y),
      .info_o(freq_info),
      .x_o(freq_x),
      .y_o(freq_y),
      .delta_o(freq_delta)
  );

  // Modulation removal
  cpr_modrem #(
      .CFG(CFG),
      .info_t(info_t)
  ) u_modrem (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .advance_i(advance[UnitModrem]),
      .settings_i(settings),
      .info_i(freq_info),
      .x_i(freq_x),
      .y_i(freq_y),
      .info_o(modrem_info),
      .est_switch_next_o(modrem_switch_next),
      .term_o(modrem_term)
  );

  // Frequency error and signal detection
  cpr_freq_est #(
      .CFG(CFG),
      .info_t(info_t)
  ) u_freq_est (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .advance_i(advance[UnitFreqEst]),
      .settings_i(settings),
      .info_i(modrem_info),
      .term_i(modrem_term),
      .update_valid_o(freq_update_valid),
      .update_o(freq_update),
      .signal_o(freq_est_signal),
      .signal_present_o(signal_present)
  );

  cpr_pipe #(
      .Depth (DelaySignal),
      .data_t(logic)
  ) u_delay_signal (
      .clk_i(clk_i),
      .advance_i(advance[UnitFreqEst]),
      .data_i(freq_est_signal),
      .data_o(unwrap_signal)
  );

  // Look-ahead Wiener filter
  cpr_wiener #(
      .CFG(CFG),
      .info_t(info_t)
  ) u_wiener (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .advance_i(advance[UnitWiener]),
      .settings_i(settings),
      .beta_i(beta),
      .info_i(modrem_info),
      .est_switch_next_i(modrem_switch_next),
      .term_i(modrem_term),
      .info_o(wiener_info),
      .estimate_o(wiener_estimate)
  );

  // Symbol delay line beside the estimator
  assign delay_in = '{x: freq_x, y: freq_y};

  cpr_pipe #(
      .Depth (DelayToUnwrap),
      .data_t(symbol_pair_t)
  ) u_delay_unwrap (
      .clk_i(clk_i),
      .advance_i(advance[UnitDelay]),
      .data_i(delay_in),
      .data_o(delay_unwrap)
  );

  cpr_pipe #(
      .Depth (DelayToDerot),
      .data_t(symbol_pair_t)
  ) u_delay_derot (
      .clk_i(clk_i),
      .advance_i(advance[UnitDelay]),
      .data_i(delay_unwrap),
      .data_o(delay_derot)
  );

  // Root, unwrap and slip corrector
  cpr_unwrap #(
      .CFG(CFG),
      .info_t(info_t)
  ) u_unwrap (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .advance_i(advance[UnitUnwrap]),
      .info_i(wiener_info),
      .estimate_i(wiener_estimate),
      .signal_i(unwrap_signal),
      .x_i(delay_unwrap.x),
      .y_i(delay_unwrap.y),
      .info_o(unwrap_info),
      .theta_o(unwrap_theta),
      .quadrant_x_o(unwrap_quadrant_x),
      .quadrant_y_o(unwrap_quadrant_y),
      .slip_o(unwrap_slip),
      .pilot_error_x_o(unwrap_pilot_error_x),
      .pilot_error_y_o(unwrap_pilot_error_y),
      .slip_pilots_o(unwrap_slip_pilots),
      .pilot_errors_o(unwrap_pilot_errors),
      .judged_pilots_o(unwrap_judged_pilots),
      .residual_num_o(unwrap_residual_num),
      .residual_den_o(unwrap_residual_den)
  );

  // Monitors, counting each beat as it enters the derotation
  assign monitor_beat = advance[UnitDerot] && unwrap_info.valid;

  cpr_monitors #(
      .CFG(CFG)
  ) u_monitors (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .clear_i(monitor_clear),
      .window_restart_i(mspe_window_write),
      .window_i(mspe_window),
      .beat_i(monitor_beat),
      .slip_pilots_i(unwrap_slip_pilots),
      .pilot_errors_i(unwrap_pilot_errors),
      .judged_pilots_i(unwrap_judged_pilots),
      .residual_num_i(unwrap_residual_num),
      .residual_den_i(unwrap_residual_den),
      .slip_count_o(slip_count),
      .pilot_error_count_o(pilot_error_count),
      .mspe_pilots_o(mspe_pilots),
      .mspe_num_o(mspe_num),
      .mspe_den_o(mspe_den)
  );

  // Derotation, slicer and output
  cpr_derot #(
      .CFG(CFG),
      .info_t(info_t),
      .out_beat_t(out_beat_t)
  ) u_derot (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .advance_i(advance[UnitDerot]),
      .settings_i(settings),
      .info_i(unwrap_info),
      .x_i(delay_derot.x),
      .y_i(delay_derot.y),
      .theta_i(unwrap_theta),
      .quadrant_x_i(unwrap_quadrant_x),
      .quadrant_y_i(unwrap_quadrant_y),
      .slip_i(unwrap_slip),
      .pilot_error_x_i(unwrap_pilot_error_x),
      .pilot_error_y_i(unwrap_pilot_error_y),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_beat_o(out_beat),
      .stall_request_o(stall_request),
      .apply_done_o(apply_done)
  );

  // Assertions
`ifndef SYNTHESIS
  a_ready_only_when_advancing :
  assert property (@(posedge clk_i) disable iff (!rst_n) in_ready_o |-> advance[UnitIngress]);
  a_stall_copies_agree :
  assert property (@(posedge clk_i) disable iff (!rst_n) stall_q == {UnitCount{stall_q[0]}});
  a_latency_within_limit :
  assert property (@(posedge clk_i) Latency <= 40);
  a_loop_update_in_time :
  assert property (@(posedge clk_i)
      LatencyFreq + LatencyModrem + FreqEstUpdateDelay <= CFG.k_delay &&
      FreqEstSignalDelay <= LatencyWiener);
`endif

endmodule
