// Tap bank driven by the equalizer's ingress, for the one-update-a-window and one-move-a-window proofs
`include "cpr_typedef.svh"
`include "cpr_eq_typedef.svh"

module cpr_eq_taps_fv #(
    parameter int unsigned Taps = 3
) (
    input logic clk_i,
    input logic rst_ni,
    input logic advance_i,
    input logic in_valid_i,
    input cpr_eq_pkg::settings_t settings_i,
    input logic result_valid_i,
    input cpr_eq_pkg::window_result_t result_i,
    input cpr_eq_pkg::cplx_grad_t [cpr_eq_pkg::Filters-1:0][Taps-1:0] grad_i,
    input logic tap_reset_i,
    input logic [$clog2(cpr_eq_pkg::Filters*Taps)-1:0] tap_index_i,
    input logic tap_write_re_i,
    input logic tap_write_im_i,
    input cpr_eq_pkg::acc_t tap_wdata_i
);

  import cpr_eq_pkg::*;

  localparam cpr_eq_cfg_t Cfg = '{lanes: 1, taps: Taps, k_update: 56};
  localparam int unsigned TapCount = Filters * Taps;

  `CPR_EQ_TYPEDEF_IN_BEAT(in_beat_t, 1)

  typedef cplx_acc_t [TapCount-1:0] bank_t;

  logic accept;
  logic accept_last;
  logic accept_report;
  window_settings_t window;
  logic auto_restart;
  logic pending;
  logic report_valid;
  logic moved;

  logic load;
  logic write;
  logic outside_reset;
  logic adapt_change;
  logic past_event_q;
  logic past_write_q;
  logic [1:0] loads_q;
  logic [1:0] changes_q;
  logic [1:0] moves_q;
  logic adapt_result;
  logic span_result_q;
  bank_t bank;
  bank_t past_bank_q;

  // Ingress as the top connects it, with the tap bank's restart events
  cpr_eq_ingress #(
      .CFG(Cfg),
      .in_beat_t(in_beat_t)
  ) u_ingress (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .advance_i(advance_i),
      .in_valid_i(in_valid_i),
      .in_ready_o(),
      .in_beat_i('0),
      .settings_i(settings_i),
      .auto_restart_i(auto_restart),
      .accept_o(accept),
      .accept_last_o(accept_last),
      .accept_report_o(accept_report),
      .window_o(window),
      .started_o(),
      .beat_count_o(),
      .info_o(),
      .x_o(),
      .y_o()
  );

  cpr_eq_taps #(
      .CFG(Cfg)
  ) u_taps (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .accept_i(accept),
      .accept_last_i(accept_last),
      .accept_report_i(accept_report),
      .window_i(window),
      .result_valid_i(result_valid_i),
      .result_i(result_i),
      .grad_i(grad_i),
      .tap_reset_i(tap_reset_i),
      .tap_index_i(tap_index_i),
      .tap_write_re_i(tap_write_re_i),
      .tap_write_im_i(tap_write_im_i),
      .tap_wdata_i(tap_wdata_i),
      .tap_rdata_o(),
      .pending_o(pending),
      .taps_o(),
      .report_valid_o(report_valid),
      .report_o(),
      .auto_restart_o(auto_restart),
      .moved_o(moved)
  );

  // The accumulators are read inside the bank, because the port shows one tap at a time
  assign bank = u_taps.h_q;

  // Events that may change the accumulators: the load at a report beat, a write, and a tap reset outside a
  // pending span
  assign load = accept_report && pending;
  assign write = tap_write_re_i || tap_write_im_i;
  assign outside_reset = tap_reset_i && !pending;

  // A change that no write or outside reset of the cycle before explains comes from adaptation
  assign adapt_change = bank != past_bank_q && !past_write_q;

  // The result of a window that adapts
  assign adapt_result = result_valid_i && !result_i.window.settings.freeze;

  always_ff @(posedge clk_i) begin
    past_bank_q <= bank;
  end

  // Loads and adaptation changes since the last beat of the window before
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_event_q <= 1'b0;
      past_write_q <= 1'b0;
      loads_q <= '0;
      changes_q <= '0;
      moves_q <= '0;
      span_result_q <= 1'b0;
    end else begin
      past_event_q <= load || write || outside_reset;
      past_write_q <= write || outside_reset;
      if (accept_last) begin
        loads_q <= '0;
        changes_q <= '0;
        moves_q <= '0;
        span_result_q <= 1'b0;
      end else begin
        if (moved && moves_q != '1) begin
          moves_q <= moves_q + 1'b1;
        end
        if (adapt_result) begin
          span_result_q <= 1'b1;
        end
        if (load && loads_q != '1) begin
          loads_q <= loads_q + 1'b1;
        end
        if (adapt_change && changes_q != '1) begin
          changes_q <= changes_q + 1'b1;
        end
      end
    end
  end

  // Properties for the prover, in the one-expression form it takes
`ifdef FORMAL
  logic first_q = 1'b1;
  logic live_q = 1'b0;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
    live_q  <= rst_ni;
  end

  // Reset first, and the stall off in reset as the top holds it
  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
    if (!rst_ni) begin
      assume (!advance_i);
    end
  end

  // Results as the correlator gives them, for the move count only. An adapting window gives one result in
  // its pending span, and the result is formed before the report beat.
  always_comb begin
    if (rst_ni) begin
      e_result_in_span : assume (!adapt_result || (pending && !span_result_q));
      e_formed_by_report : assume (!load || (span_result_q && u_taps.form_stage_q == '0));
    end
  end

  always_comb begin
    if (rst_ni) begin
      p_pending_no_overlap : assert (!(accept_last && !window.settings.freeze && pending));
      p_one_load_a_window : assert (!(load && loads_q != '0));
      p_load_only_on_accept : assert (!load || accept);
      p_changes_at_events : assert (!live_q || past_event_q || bank == past_bank_q);
      p_one_change_a_window : assert (changes_q <= 2'd1);
      p_one_move_a_window : assert (!(moved && moves_q != '0));
      c_load : cover (load);
      c_move_in_span : cover (moved && pending);
      c_reset_in_span : cover (tap_reset_i && pending);
    end
  end
`endif

  // Assertions
`ifndef SYNTHESIS
`ifndef FORMAL
  logic live_q;

  always_ff @(posedge clk_i) begin
    live_q <= rst_ni;
  end

  a_pending_no_overlap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept_last && !window.settings.freeze |-> !pending);
  a_one_load_a_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load |-> loads_q == '0);
  a_load_only_on_accept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load |-> accept);
  a_changes_at_events :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      live_q && !(load || write || outside_reset) |=> bank == past_bank_q);
  a_one_change_a_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni) changes_q <= 2'd1);
  a_one_move_a_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni) moved |-> moves_q == '0);
`endif
`endif

endmodule
