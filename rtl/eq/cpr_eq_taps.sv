// Tap bank
//
// The 4N tap accumulators, the update of each adapting window and the tap register that the FIR reads. A
// window's update is formed in five cycles after its result arrives: leakage, step, saturation, then the Y
// row rebuilt or turned. It waits as the one pending set until the window's report beat loads it. The FIR's
// tap register takes the rounded accumulators at every accepted beat, so a change made during a stall only
// reaches the beats that come after it.
module cpr_eq_taps #(
    parameter cpr_eq_pkg::cpr_eq_cfg_t CFG = cpr_eq_pkg::CPR_EQ_CFG_DEFAULT
) (
    input logic clk_i,
    input logic rst_ni,
    input logic accept_i,
    input logic accept_last_i,
    input logic accept_report_i,
    // Only the freeze of the window and the fields that the update uses are read
    // verilator lint_off UNUSEDSIGNAL
    input cpr_eq_pkg::window_settings_t window_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic result_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    input cpr_eq_pkg::window_result_t result_i,
    // verilator lint_on UNUSEDSIGNAL
    input cpr_eq_pkg::cplx_grad_t [cpr_eq_pkg::Filters-1:0][CFG.taps-1:0] grad_i,
    input logic tap_reset_i,
    input logic [$clog2(cpr_eq_pkg::Filters*CFG.taps)-1:0] tap_index_i,
    input logic tap_write_re_i,
    input logic tap_write_im_i,
    input cpr_eq_pkg::acc_t tap_wdata_i,
    output cpr_eq_pkg::cplx_acc_t tap_rdata_o,
    output logic pending_o,
    output cpr_eq_pkg::cplx_tap_t [cpr_eq_pkg::Filters-1:0][CFG.taps-1:0] taps_o,
    output logic report_valid_o,
    output cpr_eq_pkg::report_t report_o,
    output logic auto_restart_o
);

  import cpr_eq_pkg::*;

  localparam int unsigned Taps = CFG.taps;
  localparam int unsigned TapCount = Filters * Taps;
  localparam int unsigned RowTaps = 2 * Taps;
  localparam int unsigned Centre = (Taps - 1) / 2;
  localparam int unsigned ShiftWidth = 5;
  localparam int unsigned LeakWidth = 33;  // H + 2^30
  localparam int unsigned StepWidth = GradWidth + 2;  // g + leak + 2^30
  localparam int unsigned TurnWidth = AngleWidth + AccWidth + 1;  // D H + 2^29
  localparam int unsigned WideWidth = StepWidth + 1;
  localparam int unsigned TurnShiftBase = 15;
  localparam int unsigned TapRoundShift = AccWidth - TapWidth;
  localparam int unsigned FormStages = 4;

  typedef cplx_acc_t [TapCount-1:0] bank_t;
  typedef cplx_tap_t [TapCount-1:0] tap_bank_t;
  typedef logic [ShiftWidth-1:0] shift_t;
  typedef logic signed [LeakWidth-1:0] leak_wide_t;
  typedef logic signed [StepWidth-1:0] step_t;
  typedef struct packed {
    step_t re;
    step_t im;
  } cplx_step_t;
  typedef logic signed [TurnWidth-1:0] turn_t;
  typedef struct packed {
    turn_t re;
    turn_t im;
  } cplx_turn_t;
  typedef logic signed [WideWidth-1:0] wide_t;
  typedef logic signed [TapWidth:0] tap_wide_t;

  // What the forming stages keep of a window's result
  typedef struct packed {
    logic los;
    logic reload;
    logic reinit;
    logic xy_align;
    shift_t mu;
    shift_t turn_shift;
    logic signed [AngleWidth-1:0] dtheta;
  } form_t;

  function automatic bank_t centre_spike();
    bank_t bank;
    bank = '0;
    bank[FilterXX*Taps+Centre].re = acc_t'(1 << AccFrac);
    bank[FilterYY*Taps+Centre].re = acc_t'(1 << AccFrac);
    return bank;
  endfunction

  localparam bank_t Spike = centre_spike();

  localparam acc_t AccMax = {1'b0, {(AccWidth - 1) {1'b1}}};
  localparam acc_t AccMin = {1'b1, {(AccWidth - 1) {1'b0}}};
  localparam tap_t TapMax = {1'b0, {(TapWidth - 1) {1'b1}}};
  localparam logic signed [AccWidth:0] TapHalf = 1 <<< (TapRoundShift - 1);

  function automatic acc_t saturate(wide_t value);
    if (value > wide_t'(AccMax)) return AccMax;
    if (value < wide_t'(AccMin)) return AccMin;
    return acc_t'(value);
  endfunction

  function automatic acc_t leak_of(acc_t value, shift_t shift);
    leak_wide_t wide;
    if (shift == '0) return '0;
    wide = leak_wide_t'(value) + (leak_wide_t'(1) <<< (shift - 1));
    return acc_t'(wide >>> shift);
  endfunction

  // The rounded tap reaches 2^11 only at the top, so only that end saturates
  function automatic tap_t fir_tap(acc_t value);
    logic signed [AccWidth:0] wide;
    tap_wide_t rounded;
    wide = {value[AccWidth-1], value} + TapHalf;
    rounded = tap_wide_t'(wide >>> TapRoundShift);
    if (rounded > tap_wide_t'(TapMax)) return TapMax;
    return tap_t'(rounded);
  endfunction

  function automatic tap_bank_t fir_taps(bank_t bank);
    tap_bank_t taps;
    for (int index = 0; index < int'(TapCount); index++) begin
      taps[index].re = fir_tap(bank[index].re);
      taps[index].im = fir_tap(bank[index].im);
    end
    return taps;
  endfunction

  bank_t h_q;
  bank_t h_d;
  tap_bank_t taps_q;

  logic pending_q;
  logic replace_q;
  logic load_report;
  logic report_held_q;
  report_t report_q;

  logic [FormStages-1:0] form_stage_q;
  form_t form_q;
  bank_t leak_q;
  cplx_step_t [TapCount-1:0] step_sum_q;
  bank_t pending_set_q;
  cplx_turn_t [RowTaps-1:0] turn_q;

  // Accumulators, with the pending set, a tap reset or a write of this cycle
  assign load_report = accept_report_i && pending_q;

  always_comb begin
    h_d = h_q;
    if (load_report) begin
      h_d = (replace_q || tap_reset_i) ? Spike : pending_set_q;
    end else if (tap_reset_i && !pending_q) begin
      h_d = Spike;
    end
    for (int index = 0; index < int'(TapCount); index++) begin
      if (tap_write_re_i && int'(tap_index_i) == index) h_d[index].re = tap_wdata_i;
      if (tap_write_im_i && int'(tap_index_i) == index) h_d[index].im = tap_wdata_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      h_q    <= Spike;
      taps_q <= fir_taps(Spike);
    end else begin
      h_q <= h_d;
      if (accept_i) begin
        taps_q <= fir_taps(h_d);
      end
    end
  end

  assign taps_o = taps_q;
  assign tap_rdata_o = (int'(tap_index_i) < TapCount) ? h_q[tap_index_i] : '0;

  // Pending span and report
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q     <= 1'b0;
      replace_q     <= 1'b0;
      report_held_q <= 1'b0;
      report_q      <= '0;
    end else begin
      if (accept_report_i) begin
        pending_q <= 1'b0;
        replace_q <= 1'b0;
      end else if (tap_reset_i && pending_q) begin
        replace_q <= 1'b1;
      end
      if (accept_last_i && !window_i.settings.freeze) begin
        pending_q <= 1'b1;
      end

      if (result_valid_i) begin
        report_held_q <= 1'b1;
        report_q <= '{
            los: result_i.los,
            reload: result_i.reload,
            reinit: result_i.reinit,
            error_power: result_i.error_power,
            omega: result_i.omega
        };
      end else if (accept_report_i) begin
        report_held_q <= 1'b0;
      end
    end
  end

  assign pending_o = pending_q;
  assign report_valid_o = accept_report_i && report_held_q;
  assign report_o = report_q;
  assign auto_restart_o = tap_reset_i ||
      (report_valid_o && (report_q.los || report_q.reload || report_q.reinit));

  // Forming stages: leak, step sum, stepped taps, turn products, Y row
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      form_stage_q <= '0;
      form_q <= '0;
    end else begin
      form_stage_q <= {
        form_stage_q[FormStages-2:0], result_valid_i && !result_i.window.settings.freeze
      };
      if (result_valid_i) begin
        form_q.los <= result_i.los;
        form_q.reload <= result_i.reload;
        form_q.reinit <= result_i.reinit;
        form_q.xy_align <= result_i.window.settings.xy_align;
        form_q.mu <= result_i.window.dd ? result_i.window.settings.mu_dd :
            result_i.window.settings.mu_cma;
        form_q.turn_shift <= shift_t'(TurnShiftBase) +
            ((result_i.window.settings.xy_shift == '0) ? shift_t'(1) :
             shift_t'(result_i.window.settings.xy_shift));
        form_q.dtheta <= result_i.dtheta;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (result_valid_i) begin
      for (int index = 0; index < int'(TapCount); index++) begin
        leak_q[index].re <= leak_of(h_q[index].re, result_i.window.settings.lambda);
        leak_q[index].im <= leak_of(h_q[index].im, result_i.window.settings.lambda);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (form_stage_q[0]) begin
      for (int index = 0; index < int'(TapCount); index++) begin
        step_sum_q[index].re <= step_t'(grad_i[index/Taps][index%Taps].re) + step_t'(leak_q[index].re) +
            ((form_q.mu == '0) ? step_t'(0) : (step_t'(1) <<< (form_q.mu - 1)));
        step_sum_q[index].im <= step_t'(grad_i[index/Taps][index%Taps].im) + step_t'(leak_q[index].im) +
            ((form_q.mu == '0) ? step_t'(0) : (step_t'(1) <<< (form_q.mu - 1)));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_set_q <= Spike;
    end else if (form_stage_q[1]) begin
      if (form_q.los) begin
        pending_set_q <= h_q;
      end else if (form_q.reload) begin
        pending_set_q <= Spike;
      end else begin
        for (int index = 0; index < int'(TapCount); index++) begin
          pending_set_q[index].re <= saturate(
              wide_t'(h_q[index].re) - wide_t'(step_t'(step_sum_q[index].re >>> form_q.mu))
          );
          pending_set_q[index].im <= saturate(
              wide_t'(h_q[index].im) - wide_t'(step_t'(step_sum_q[index].im >>> form_q.mu))
          );
        end
      end
    end else if (form_stage_q[3] && !form_q.los && !form_q.reload) begin
      for (int tap = 0; tap < int'(Taps); tap++) begin
        if (form_q.reinit) begin
          // Unitary constraint from the stepped X row
          pending_set_q[FilterYY*Taps+tap].re <= pending_set_q[FilterXX*Taps+Taps-1-tap].re;
          pending_set_q[FilterYY*Taps+tap].im <= saturate(
              -wide_t'(pending_set_q[FilterXX*Taps+Taps-1-tap].im)
          );
          pending_set_q[FilterYX*Taps+tap].re <= saturate(
              -wide_t'(pending_set_q[FilterXY*Taps+Taps-1-tap].re)
          );
          pending_set_q[FilterYX*Taps+tap].im <= pending_set_q[FilterXY*Taps+Taps-1-tap].im;
        end
      end
      if (!form_q.reinit && form_q.xy_align) begin
        for (int index = 0; index < int'(RowTaps); index++) begin
          pending_set_q[RowTaps+index].re <= saturate(
              wide_t'(pending_set_q[RowTaps+index].re) -
                                                      wide_t'(turn_q[index].re >>> form_q.turn_shift)
          );
          pending_set_q[RowTaps+index].im <= saturate(
              wide_t'(pending_set_q[RowTaps+index].im) +
                                                      wide_t'(turn_q[index].im >>> form_q.turn_shift)
          );
        end
      end
    end
  end

  // Turn products of the Y row, with the rounding half
  always_ff @(posedge clk_i) begin
    if (form_stage_q[2]) begin
      for (int index = 0; index < int'(RowTaps); index++) begin
        turn_q[index].re <= form_q.dtheta * pending_set_q[RowTaps+index].im +
            (turn_t'(1) <<< (form_q.turn_shift - 1));
        turn_q[index].im <= form_q.dtheta * pending_set_q[RowTaps+index].re +
            (turn_t'(1) <<< (form_q.turn_shift - 1));
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic update_seen_q;
  logic formed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_seen_q <= 1'b0;
      formed_q <= 1'b0;
    end else if (accept_report_i) begin
      update_seen_q <= 1'b0;
      formed_q <= 1'b0;
    end else begin
      if (result_valid_i && !result_i.window.settings.freeze) update_seen_q <= 1'b1;
      if (form_stage_q[FormStages-1]) formed_q <= 1'b1;
    end
  end

  a_taps_change_at_events :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(load_report || tap_write_re_i || tap_write_im_i || (tap_reset_i && !pending_q))
                   |=> $stable(
      h_q
  ));
  a_fir_taps_at_accept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !accept_i |=> $stable(taps_q));
  a_one_update_per_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   result_valid_i && !result_i.window.settings.freeze |-> !update_seen_q);
  a_update_inside_span :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   result_valid_i && !result_i.window.settings.freeze |-> pending_q);
  a_result_before_report :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_report |-> formed_q);
  a_report_released :
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_valid_i |-> !report_held_q);
  a_pending_set_by_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !pending_q ##1 pending_q |-> $past(
      accept_last_i
  ));
  a_pending_cleared_by_report :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_q ##1 !pending_q |-> $past(
      accept_report_i
  ));
  a_no_write_when_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tap_write_re_i || tap_write_im_i |-> !pending_q && int'(tap_index_i) < TapCount);

  // The step and the turn move each part towards their sign and saturate instead of wrapping
  for (genvar index = 0; index < TapCount; index++) begin : g_saturate
    step_t step_re;
    step_t step_im;
    assign step_re = step_sum_q[index].re >>> form_q.mu;
    assign step_im = step_sum_q[index].im >>> form_q.mu;

    a_step_saturates :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     form_stage_q[1] && !form_q.los && !form_q.reload |=>
                     (step_re >= 0 ? pending_set_q[index].re <= h_q[index].re :
                                     pending_set_q[index].re >= h_q[index].re) &&
                     (step_im >= 0 ? pending_set_q[index].im <= h_q[index].im :
                                     pending_set_q[index].im >= h_q[index].im));
  end

  for (genvar index = 0; index < RowTaps; index++) begin : g_turn_saturate
    turn_t turn_re;
    turn_t turn_im;
    assign turn_re = turn_q[index].re >>> form_q.turn_shift;
    assign turn_im = turn_q[index].im >>> form_q.turn_shift;

    a_turn_saturates :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     form_stage_q[3] && !form_q.los && !form_q.reload && !form_q.reinit && form_q.xy_align
                     |=> (turn_re >= 0 ? pending_set_q[RowTaps+index].re <= $past(
        pending_set_q[RowTaps+index].re
    ) : pending_set_q[RowTaps+index].re >= $past(
        pending_set_q[RowTaps+index].re
    )) && (turn_im >= 0 ? pending_set_q[RowTaps+index].im >= $past(
        pending_set_q[RowTaps+index].im
    ) : pending_set_q[RowTaps+index].im <= $past(
        pending_set_q[RowTaps+index].im
    )));
  end
`endif

endmodule
