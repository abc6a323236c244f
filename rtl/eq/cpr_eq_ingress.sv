// The ingress registers each accepted beat behind the last N - 2 samples of the previous beat, which gives
// the FIR the full reach of all lanes in one sample window. We count the beats of the accumulation window in
// progress, tag its first and last beat and flag its report beat. At the first beat we copy the settings and
// pick CMA or DD for the window from the mode and, in AUTO, from the count of adapting windows.
module cpr_eq_ingress #(
    parameter cpr_eq_pkg::cpr_eq_cfg_t CFG = cpr_eq_pkg::CPR_EQ_CFG_DEFAULT,
    parameter type in_beat_t = cpr_eq_beat_pkg::in_beat_t
) (
    input  logic                                                          clk_i,
    input  logic                                                          rst_ni,
    input  logic                                                          advance_i,
    input  logic                                                          in_valid_i,
    output logic                                                          in_ready_o,
    input  in_beat_t                                                      in_beat_i,
    input  cpr_eq_pkg::settings_t                                         settings_i,
    input  logic                                                          auto_restart_i,
    output logic                                                          accept_o,
    output logic                                                          accept_last_o,
    output logic                                                          accept_report_o,
    output cpr_eq_pkg::window_settings_t                                  window_o,
    output logic                                                          started_o,
    output logic                         [cpr_eq_pkg::BeatCountWidth-1:0] beat_count_o,
    output cpr_eq_pkg::info_t                                             info_o,
    output cpr_eq_pkg::cplx8_t           [      2*CFG.lanes+CFG.taps-3:0] x_o,
    output cpr_eq_pkg::cplx8_t           [      2*CFG.lanes+CFG.taps-3:0] y_o
);

  import cpr_eq_pkg::*;

  localparam int unsigned Lanes = CFG.lanes;
  localparam int unsigned Taps = CFG.taps;
  localparam int unsigned BeatSamples = 2 * Lanes;
  localparam int unsigned HistorySamples = Taps - 2;
  localparam int unsigned WindowSamples = BeatSamples + HistorySamples;
  localparam int unsigned PositionWidth = WindowLogMax;
  localparam int unsigned GlogLimit = WindowLogMax - WindowLogMin;
  localparam int unsigned AutoCountWidth = $bits(settings_i.auto_windows);
  localparam int unsigned LogWidth = $bits(window_o.window_log);
  localparam int unsigned GlogWidth = $bits(settings_i.glog);

  typedef logic [PositionWidth-1:0] position_t;
  typedef logic [AutoCountWidth-1:0] auto_count_t;
  typedef logic [LogWidth-1:0] window_log_t;

  localparam window_settings_t WindowReset = '{
      settings: SettingsReset,
      dd: 1'b0,
      window_log: window_log_t'(WindowLogMin)
  };

  logic accept;
  logic first;
  logic last;
  logic start_window;
  logic started_q;
  position_t position_q;
  position_t window_end;
  logic [BeatCountWidth-1:0] beat_count_q;

  cplx8_t [HistorySamples-1:0] history_x_q;
  cplx8_t [HistorySamples-1:0] history_y_q;

  logic restart;
  logic restart_pending_q;
  logic auto_window;
  logic previous_auto_q;
  auto_count_t auto_count_q;
  auto_count_t auto_base;
  window_settings_t window_d;
  window_settings_t window_q;

  info_t info_d;

  // Handshake
  assign in_ready_o = advance_i;
  assign accept = in_valid_i && advance_i;
  assign accept_o = accept;

  // Position in the window in progress
  // At a first beat the end is still read from the previous window's settings. This is harmless because the
  // position is 0 there and G is at least 64.
  assign window_end = position_t'((1 << window_q.window_log) - 1);
  assign first = (position_q == '0);
  assign last = (position_q == window_end);
  assign start_window = accept && first;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      position_q <= '0;
    end else if (accept) begin
      position_q <= last ? '0 : position_q + 1'b1;
    end
  end

  assign accept_last_o   = accept && last;
  assign accept_report_o = accept && (position_q == position_t'(CFG.k_update));

  // Beat count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      beat_count_q <= '0;
    end else if (accept) begin
      started_q <= 1'b1;
      beat_count_q <= beat_count_q + 1'b1;
    end
  end

  assign started_o = started_q;
  assign beat_count_o = beat_count_q;

  // AUTO count
  // We read the restart pulse as well as the pending flag, because a restart in the cycle of a first beat
  // counts for that window.
  assign restart = restart_pending_q || auto_restart_i;
  assign auto_window = (settings_i.mode == ModeAuto);
  assign auto_base = (restart || !previous_auto_q) ? '0 : auto_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_pending_q <= 1'b0;
      previous_auto_q <= 1'b0;
      auto_count_q <= '0;
    end else if (start_window) begin
      restart_pending_q <= 1'b0;
      previous_auto_q <= auto_window;
      auto_count_q <= auto_base;
      if (auto_window && !settings_i.freeze && auto_base != '1) begin
        auto_count_q <= auto_base + 1'b1;
      end
    end else if (auto_restart_i) begin
      restart_pending_q <= 1'b1;
    end
  end

  // Window settings
  always_comb begin
    window_d.settings = settings_i;
    unique case (settings_i.mode)
      ModeAuto: window_d.dd = (auto_base >= settings_i.auto_windows);
      ModeDd, ModeDd3: window_d.dd = 1'b1;
      default: window_d.dd = 1'b0;
    endcase
    if (settings_i.glog > GlogWidth'(GlogLimit)) begin
      window_d.window_log = window_log_t'(WindowLogMax);
    end else begin
      window_d.window_log = window_log_t'(WindowLogMin) + window_log_t'(settings_i.glog);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q <= WindowReset;
    end else if (!started_q || start_window) begin
      window_q <= window_d;
    end
  end

  assign window_o = window_q;

  // Sample history
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_x_q <= '0;
      history_y_q <= '0;
    end else if (accept) begin
      history_x_q <= in_beat_i.x[BeatSamples-1-:HistorySamples];
      history_y_q <= in_beat_i.y[BeatSamples-1-:HistorySamples];
    end
  end

  // Output register
  // The register loads whenever the pipeline advances, and in_valid_i then stands for the handshake. A bubble
  // carries whatever the input holds, with its valid low.
  always_comb begin
    info_d = '0;
    info_d.valid = in_valid_i;
    if (in_valid_i) begin
      info_d.first = first;
      info_d.last  = last;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      info_o <= '0;
    end else if (advance_i) begin
      info_o <= info_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      x_o <= {in_beat_i.x, history_x_q};
      y_o <= {in_beat_i.y, history_y_q};
    end
  end

  // Assertions
`ifndef SYNTHESIS
  // No disable, because this checks reset itself
  // verilator lint_off SYNCASYNCNET
  a_no_accept_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !in_ready_o);
  // verilator lint_on SYNCASYNCNET

  a_ready_is_advance :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_ready_o == advance_i);
  a_accept_is_handshake :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept_o == (in_valid_i && in_ready_o));
  a_last_needs_accept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept_last_o |-> accept_o && !first);
  a_report_needs_accept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept_report_o |-> accept_o && !first);
  a_last_restarts_position :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept_last_o |=> first);
  a_position_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni) position_q <= window_end);
  a_position_zero_until_started :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !started_o |-> first);
  a_window_log_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      window_o.window_log >= window_log_t'(WindowLogMin) &&
          window_o.window_log <= window_log_t'(WindowLogMax));
  a_window_held_inside :
  assert property (@(posedge clk_i) disable iff (!rst_ni) started_o && !start_window |=> $stable(
      window_o
  ));
  a_window_taken_at_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_window |=> window_o == $past(
      window_d
  ));
  a_beat_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |=> beat_count_o == $past(
      beat_count_o
  ) + 1'b1 && started_o);
  a_beat_count_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !accept |=> $stable(beat_count_o));
  a_restart_consumed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_window |=> !restart_pending_q);
  a_restart_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      auto_restart_i && !start_window |=> restart_pending_q);
  a_history_from_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |=> history_x_q == $past(
      in_beat_i.x[BeatSamples-1-:HistorySamples]
  ) && history_y_q == $past(
      in_beat_i.y[BeatSamples-1-:HistorySamples]
  ));
  a_window_holds_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept |=> x_o[WindowSamples-1-:BeatSamples] == $past(
      in_beat_i.x
  ) && y_o[WindowSamples-1-:BeatSamples] == $past(
      in_beat_i.y
  ));
  a_info_valid_is_accept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) advance_i |=> info_o.valid == $past(
      accept
  ));
  a_info_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !advance_i |=> $stable(info_o));
  a_bubble_has_no_tags :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !info_o.valid |-> !info_o.first && !info_o.last);
`endif

endmodule
