// Tap bank
//
// The 4N tap accumulators, the update of each adapting window and the tap register that the FIR reads. A
// window's result is copied once per tap as it arrives, together with the step's scale, which we take from
// the window's input power in that cycle. The update then takes ten more cycles: leakage and r g in two
// halves of r, the halves added and the leak rounded, the shift of r g and H less the rounded leak, H less
// the rounded r g, saturation, the turn products in two halves, their sum, the rounded turn, the Y row
// rebuilt or turned, and the row move. It waits as the one pending set until the window's report beat loads
// it. The FIR's tap register takes the rounded accumulators at every accepted beat, so a change made during
// a stall only reaches the beats that come after it. The row-centring measurement reads that register after
// the window's last beat, and its decision runs beside the step.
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
    output logic auto_restart_o,
    output logic moved_o
);

  import cpr_eq_pkg::*;

  localparam int unsigned Taps = CFG.taps;
  localparam int unsigned TapCount = Filters * Taps;
  localparam int unsigned RowTaps = 2 * Taps;
  localparam int unsigned Centre = (Taps - 1) / 2;
  localparam int unsigned ShiftWidth = 5;
  localparam int unsigned LeakWidth = 32;  // H, with the bit below a shift of 31
  localparam int unsigned FactorWidth = 6;  // r, 24 to 47
  localparam int unsigned FactorSplit = FactorWidth / 2;
  localparam int unsigned FractionWidth = 4;  // f
  localparam int unsigned FactorScale = 1536;  // r = round(1536 / (33 + 2 f)), which is 768 / (16.5 + f)
  localparam int unsigned PositionWidth = $clog2(InputPowerWidth);  // n
  localparam int unsigned AlignWidth = 32;  // P, left-aligned for the leading one
  localparam int unsigned NormShiftWidth = 6;  // s, up to 43
  localparam int unsigned NormShiftBase = 17;
  localparam int unsigned ScaledWidth = GradWidth + FactorWidth;  // r g
  localparam int unsigned HalfWidth = GradWidth + FactorSplit;  // g times three bits of r
  localparam int unsigned StepWidth = ScaledWidth;  // r g and the rounded leak stay under 2^37, as r <= 47
  localparam int unsigned TurnWidth = AngleWidth + AccWidth;  // D H
  localparam int unsigned TurnIndexWidth = $clog2(TurnWidth);
  localparam int unsigned TurnSplit = AccWidth / 2;
  localparam int unsigned TurnPartWidth = AngleWidth + AccWidth - TurnSplit + 1;
  localparam int unsigned RowWidth = AccWidth + 2;  // H and the rounded turn, which stays under 2^23
  localparam int unsigned WideWidth = StepWidth + 1;
  localparam int unsigned TurnShiftBase = 15;
  localparam int unsigned TapRoundShift = AccWidth - TapWidth;
  localparam int unsigned FormStages = LatencyForm;
  localparam int unsigned LimitChunk = EnergyWidth / 2;  // the limits' products by 10-bit chunks
  localparam int unsigned LimitXWidth = CentreLimitWidth + EnergyWidth;
  localparam int unsigned LimitPartWidth = CentreLimitWidth + LimitChunk;
  localparam int unsigned LimitYWidth = CentreLimitWidth + EnergyProductWidth;
  localparam int unsigned MoveTaps = 2;
  localparam logic [CentreLimitWidth-1:0] CentreLimitMin = 4;

  // Forming stages, by the bit of form_stage_q that moves them
  localparam int unsigned StageLeak = 0;
  localparam int unsigned StageScaled = 1;
  localparam int unsigned StageRound = 2;
  localparam int unsigned StageStep = 3;
  localparam int unsigned StageStepped = 4;
  localparam int unsigned StageProduct = 5;
  localparam int unsigned StageTurnSum = 6;
  localparam int unsigned StageTurnShift = 7;
  localparam int unsigned StageRow = 8;
  localparam int unsigned StageMove = 9;

  typedef cplx_acc_t [TapCount-1:0] bank_t;
  typedef cplx_tap_t [TapCount-1:0] tap_bank_t;
  typedef logic [ShiftWidth-1:0] shift_t;
  typedef logic signed [LeakWidth-1:0] leak_wide_t;
  typedef logic [FactorWidth-1:0] factor_t;
  typedef logic [NormShiftWidth-1:0] norm_shift_t;
  typedef logic [InputPowerWidth-1:0] input_power_t;
  typedef logic signed [HalfWidth-1:0] half_t;
  typedef struct packed {
    half_t low;
    half_t high;
  } halves_t;
  typedef struct packed {
    halves_t re;
    halves_t im;
  } cplx_halves_t;
  typedef struct packed {
    logic re;
    logic im;
  } cplx_bit_t;
  typedef logic signed [ScaledWidth-1:0] scaled_t;
  typedef struct packed {
    scaled_t re;
    scaled_t im;
  } cplx_scaled_t;
  typedef logic signed [TurnWidth-1:0] turn_t;
  typedef struct packed {
    turn_t re;
    turn_t im;
  } cplx_turn_t;
  typedef logic signed [TurnPartWidth-1:0] turn_part_t;
  typedef struct packed {
    turn_part_t low;
    turn_part_t high;
  } turn_parts_t;
  typedef struct packed {
    turn_parts_t re;
    turn_parts_t im;
  } cplx_turn_parts_t;
  typedef logic signed [RowWidth-1:0] row_wide_t;
  typedef struct packed {
    row_wide_t re;
    row_wide_t im;
  } cplx_row_wide_t;
  typedef logic signed [AccWidth:0] leaked_t;
  typedef struct packed {
    leaked_t re;
    leaked_t im;
  } cplx_leaked_t;
  typedef logic signed [WideWidth-1:0] wide_t;
  typedef struct packed {
    wide_t re;
    wide_t im;
  } cplx_wide_t;
  typedef logic signed [TapWidth:0] tap_wide_t;
  typedef logic [CentreLimitWidth-1:0] limit_t;
  typedef logic [LimitXWidth-1:0] limit_x_t;
  typedef logic [LimitPartWidth-1:0] limit_part_t;
  typedef logic [LimitYWidth-1:0] limit_y_t;

  // Leading one of P and the four bits below it
  typedef struct packed {
    logic [PositionWidth-1:0] position;
    logic [FractionWidth-1:0] fraction;
  } lead_t;

  typedef factor_t [(1<<FractionWidth)-1:0] factors_t;

  // Settings of the step, one copy per tap
  typedef struct packed {
    logic   hold;
    logic   reload;
    logic   leak_on;
    shift_t lambda;
    shift_t mu;
  } step_control_t;

  // Scale of the step, one copy per part of each tap, because a bit of one copy per tap drove both parts'
  // products and shifts and was the latest path of the tap bank
  typedef struct packed {
    factor_t     factor;
    norm_shift_t norm_shift;
  } scale_t;

  typedef struct packed {
    scale_t re;
    scale_t im;
  } cplx_scale_t;

  // Settings of the Y row, one copy per tap of the row
  typedef struct packed {
    logic   rebuild;
    logic   turn;
    shift_t turn_shift;
    angle_t dtheta;
  } row_control_t;

  // Row centring of the window: whether it may move a row, and its limits in quarter taps
  typedef struct packed {
    logic   allow;
    limit_t limit_x;
    limit_t limit_y;
  } centre_control_t;

  // Decided move, and one copy per tap for the move stage
  typedef struct packed {
    logic both;  // rule 1, all four filters
    logic y_row;  // rule 2, filters YX and YY
    logic earlier;  // to H(k + 2), else to H(k - 2)
  } move_t;

  typedef struct packed {
    logic shift;
    logic earlier;
  } move_control_t;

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

  function automatic limit_t centre_limit(limit_t value);
    return (value < CentreLimitMin) ? CentreLimitMin : value;
  endfunction

  // Accumulator k of the pending set after a move of two taps, zero where the source lies outside the row
  function automatic cplx_acc_t moved_of(bank_t bank, int unsigned index, logic earlier);
    int unsigned tap;
    tap = index % Taps;
    if (earlier) return (tap + MoveTaps < Taps) ? bank[index+MoveTaps] : '0;
    return (tap >= MoveTaps) ? bank[index-MoveTaps] : '0;
  endfunction

  function automatic acc_t saturate(wide_t value);
    if (value > wide_t'(AccMax)) return AccMax;
    if (value < wide_t'(AccMin)) return AccMin;
    return acc_t'(value);
  endfunction

  function automatic acc_t saturate_row(row_wide_t value);
    if (value > row_wide_t'(AccMax)) return AccMax;
    if (value < row_wide_t'(AccMin)) return AccMin;
    return acc_t'(value);
  endfunction

  // Step factors r by f
  function automatic factors_t step_factors();
    factors_t factors;
    int unsigned mantissa;
    for (int fraction = 0; fraction < (1 << FractionWidth); fraction++) begin
      mantissa = (1 << (FractionWidth + 1)) + 1 + 2 * fraction;
      factors[fraction] = factor_t'((2 * FactorScale + mantissa) / (2 * mantissa));
    end
    return factors;
  endfunction

  localparam factors_t StepFactors = step_factors();

  // Leading one of P by halving, with P = 1 for an input power of 0
  function automatic lead_t lead_of(input_power_t power);
    logic [AlignWidth-1:0] aligned;
    logic [PositionWidth-1:0] zeros;
    lead_t lead;
    aligned = {power | input_power_t'(power == '0), (AlignWidth - InputPowerWidth)'(0)};
    zeros   = '0;
    if (aligned[AlignWidth-1-:16] == '0) begin
      zeros[4] = 1'b1;
      aligned  = aligned << 16;
    end
    if (aligned[AlignWidth-1-:8] == '0) begin
      zeros[3] = 1'b1;
      aligned  = aligned << 8;
    end
    if (aligned[AlignWidth-1-:4] == '0) begin
      zeros[2] = 1'b1;
      aligned  = aligned << 4;
    end
    if (aligned[AlignWidth-1-:2] == '0) begin
      zeros[1] = 1'b1;
      aligned  = aligned << 2;
    end
    if (!aligned[AlignWidth-1]) begin
      zeros[0] = 1'b1;
      aligned  = aligned << 1;
    end
    lead.position = PositionWidth'(InputPowerWidth - 1) - zeros;
    lead.fraction = aligned[AlignWidth-2-:FractionWidth];
    return lead;
  endfunction

  // s = max(n + mu + log2 G - 17, 0)
  function automatic norm_shift_t norm_shift_of(logic [PositionWidth-1:0] position, shift_t mu,
                                                logic [3:0] window_log);
    norm_shift_t sum;
    sum = norm_shift_t'(position) + norm_shift_t'(mu) + norm_shift_t'(window_log);
    return (sum > norm_shift_t'(NormShiftBase)) ? sum - norm_shift_t'(NormShiftBase) : '0;
  endfunction

  // r g by the low and high halves of r, one partial product for each bit
  function automatic halves_t halves_of(grad_t value, factor_t factor);
    half_t [FactorWidth-1:0] partial;
    halves_t halves;
    for (int bit_index = 0; bit_index < int'(FactorWidth); bit_index++) begin
      partial[bit_index] = factor[bit_index] ? half_t'(value) <<< (bit_index % FactorSplit) : '0;
    end
    halves = '0;
    for (int bit_index = 0; bit_index < int'(FactorSplit); bit_index++) begin
      halves.low += partial[bit_index];
      halves.high += partial[FactorSplit+bit_index];
    end
    return halves;
  endfunction

  function automatic scaled_t scaled_of(halves_t halves);
    return scaled_t'(halves.low) + (scaled_t'(halves.high) <<< FactorSplit);
  endfunction

  // Rounded shifts, (value + 2^(shift-1)) >>> shift, as the floor plus the bit below the shift. For r g we
  // keep that bit apart and subtract it in the next stage as the carry of H less the floor, which keeps a
  // 38-bit increment out of the shift's stage. The bit is read from a sign extension as wide as the shift can
  // count, so that every shift, 0 included, reads a real bit instead of an x, which the equivalence check
  // would otherwise have to leave open.
  function automatic logic scaled_round_of(scaled_t value, norm_shift_t shift);
    logic signed [(1<<NormShiftWidth)-1:0] wide;
    if (shift == '0) return 1'b0;
    wide = (1 << NormShiftWidth)'(value);
    return wide[shift-norm_shift_t'(1)];
  endfunction

  function automatic acc_t leak_round_of(acc_t value, shift_t shift);
    leak_wide_t wide;
    if (shift == '0) return value;
    wide = leak_wide_t'(value);
    return acc_t'((wide >>> shift) + leak_wide_t'({1'b0, wide[shift-shift_t'(1)]}));
  endfunction

  // The turn's shift is at least 16, so it never needs the unshifted case. The bit's index is taken in the
  // shift's own five bits, so that it never passes the end of D H and leaves no x for the equivalence check.
  function automatic row_wide_t turned_of(turn_t value, shift_t shift);
    return row_wide_t'(value >>> shift) +
        row_wide_t'(value[TurnIndexWidth'(shift_t'(shift - shift_t'(1)))]);
  endfunction

  // A part of D H, with H split into a signed high half and an unsigned low half
  function automatic turn_parts_t turn_parts_of(angle_t dtheta, acc_t value);
    turn_parts_t parts;
    logic signed [TurnSplit:0] low;
    logic signed [AccWidth-TurnSplit-1:0] high;
    low = {1'b0, value[TurnSplit-1:0]};
    high = value[AccWidth-1:TurnSplit];
    parts.low = dtheta * low;
    parts.high = dtheta * high;
    return parts;
  endfunction

  function automatic turn_t turn_of(turn_parts_t parts);
    return turn_t'(parts.low) + (turn_t'(parts.high) <<< TurnSplit);
  endfunction

  // rnd(H, lambda) as the floor plus the bit below the shift, which keeps the adder after the shifter
  function automatic acc_t leak_of(acc_t value, logic leak_on, shift_t shift);
    leak_wide_t wide;
    if (!leak_on) return '0;
    wide = leak_wide_t'(value);
    return acc_t'((wide >>> shift) + leak_wide_t'({1'b0, wide[shift-shift_t'(1)]}));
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

  logic measure_start;
  logic measure_done;
  centre_measure_t measure;
  centre_control_t centre_control_d;
  centre_control_t centre_control_q;
  limit_part_t [1:0] limit_x_parts_q;
  limit_part_t [3:0] limit_y_parts_q;
  limit_x_t limit_x_q;
  limit_x_t [1:0] limit_y_halves_q;
  limit_y_t limit_y_q;
  logic rule_x_q;
  logic rule_y_q;
  move_t move_q;
  (* keep *) move_control_t [TapCount-1:0] move_control_q;
  logic moved_q;

  logic [FormStages-1:0] form_stage_q;
  shift_t step_shift;
  lead_t power_lead;
  shift_t turn_shift;
  step_control_t step_control_d;
  scale_t scale_d;
  row_control_t row_control_d;
  // Synthesis would merge equal registers, so keep marks each copy as its own.
  (* keep *) step_control_t [TapCount-1:0] step_control_q;
  (* keep *) cplx_scale_t [TapCount-1:0] scale_q;
  (* keep *) row_control_t [RowTaps-1:0] row_control_q;
  (* keep *) logic [TapCount-1:0] stepped_strobe_q;
  (* keep *) logic [RowTaps-1:0] row_strobe_q;
  bank_t leak_q;
  cplx_halves_t [TapCount-1:0] halves_q;
  cplx_scaled_t [TapCount-1:0] scaled_q;
  bank_t leak_round_q;
  cplx_scaled_t [TapCount-1:0] scaled_floor_q;
  cplx_bit_t [TapCount-1:0] scaled_round_q;
  cplx_leaked_t [TapCount-1:0] leaked_q;
  cplx_wide_t [TapCount-1:0] unsaturated_q;
  bank_t pending_set_q;
  cplx_turn_parts_t [RowTaps-1:0] turn_parts_q;
  cplx_turn_t [RowTaps-1:0] turn_q;
  cplx_row_wide_t [RowTaps-1:0] turned_q;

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
      if (measure_start) begin
        pending_q <= 1'b1;
      end

      if (result_valid_i) begin
        report_held_q <= 1'b1;
        report_q <= '{
            los: result_i.los,
            reload: result_i.reload,
            reinit: result_i.reinit,
            shift: 1'b0,
            measured: !result_i.window.settings.freeze,
            centroid_x: result_i.window.settings.freeze ? '0 : measure.centroid_x,
            centroid_y: result_i.window.settings.freeze ? '0 : measure.centroid_y,
            error_power: result_i.error_power,
            omega: result_i.omega
        };
      end else if (accept_report_i) begin
        report_held_q <= 1'b0;
      end
      if (form_stage_q[StageMove]) begin
        report_q.shift <= moved_q;
      end
    end
  end

  assign pending_o = pending_q;
  assign report_valid_o = accept_report_i && report_held_q;
  assign report_o = report_q;
  assign auto_restart_o = tap_reset_i ||
      (report_valid_o && (report_q.los || report_q.reload || report_q.reinit));

  // Row-centring measurement, on the taps after the last beat of a window that adapts
  assign measure_start = accept_last_i && !window_i.settings.freeze;

  cpr_eq_centroid #(
      .CFG(CFG)
  ) u_centroid (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(measure_start),
      .taps_i(taps_q),
      .done_o(measure_done),
      .measure_o(measure)
  );

  // Settings of the window, decoded and copied per tap
  always_comb begin
    step_shift = result_i.window.dd ? result_i.window.settings.mu_dd : result_i.window.settings.mu_cma;
    power_lead = lead_of(result_i.input_power);
    turn_shift = shift_t'(TurnShiftBase) + ((result_i.window.settings.xy_shift == '0) ? shift_t'(1) :
        shift_t'(result_i.window.settings.xy_shift));

    step_control_d.hold = result_i.los;
    step_control_d.reload = result_i.reload;
    step_control_d.leak_on = result_i.window.settings.lambda != '0;
    step_control_d.lambda = result_i.window.settings.lambda;
    step_control_d.mu = step_shift;
    scale_d.factor = StepFactors[power_lead.fraction];
    scale_d.norm_shift = norm_shift_of(power_lead.position, step_shift, result_i.window.window_log);

    row_control_d.rebuild = !result_i.los && !result_i.reload && result_i.reinit;
    row_control_d.turn = !result_i.los && !result_i.reload && !result_i.reinit &&
        result_i.window.settings.xy_align;
    row_control_d.turn_shift = turn_shift;
    row_control_d.dtheta = result_i.dtheta;

    centre_control_d.allow = result_i.window.settings.centre && !result_i.window.settings.freeze &&
        !result_i.los && !result_i.reload && !result_i.reinit;
    centre_control_d.limit_x = centre_limit(result_i.window.settings.centre_tc);
    centre_control_d.limit_y = centre_limit(result_i.window.settings.centre_td);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      form_stage_q     <= '0;
      stepped_strobe_q <= '0;
      row_strobe_q     <= '0;
      step_control_q   <= '0;
      scale_q          <= '0;
      row_control_q    <= '0;
      centre_control_q <= '0;
    end else begin
      form_stage_q <= {
        form_stage_q[FormStages-2:0], result_valid_i && !result_i.window.settings.freeze
      };
      stepped_strobe_q <= {TapCount{form_stage_q[StageStepped-1]}};
      row_strobe_q <= {RowTaps{form_stage_q[StageRow-1]}};
      if (result_valid_i) begin
        for (int index = 0; index < int'(TapCount); index++) begin
          step_control_q[index] <= step_control_d;
          scale_q[index] <= '{re: scale_d, im: scale_d};
        end
        for (int index = 0; index < int'(RowTaps); index++) begin
          row_control_q[index] <= row_control_d;
        end
        centre_control_q <= centre_control_d;
      end
    end
  end

  // Leakage and r g by halves of r, then the halves added and the leak rounded
  always_ff @(posedge clk_i) begin
    if (form_stage_q[StageLeak]) begin
      for (int index = 0; index < int'(TapCount); index++) begin
        leak_q[index].re <= leak_of(
            h_q[index].re, step_control_q[index].leak_on, step_control_q[index].lambda
        );
        leak_q[index].im <= leak_of(
            h_q[index].im, step_control_q[index].leak_on, step_control_q[index].lambda
        );
        halves_q[index].re <= halves_of(grad_i[index/Taps][index%Taps].re, scale_q[index].re.factor);
        halves_q[index].im <= halves_of(grad_i[index/Taps][index%Taps].im, scale_q[index].im.factor);
      end
    end
    if (form_stage_q[StageScaled]) begin
      for (int index = 0; index < int'(TapCount); index++) begin
        scaled_q[index].re <= scaled_of(halves_q[index].re);
        scaled_q[index].im <= scaled_of(halves_q[index].im);
        leak_round_q[index].re <= leak_round_of(leak_q[index].re, step_control_q[index].mu);
        leak_round_q[index].im <= leak_round_of(leak_q[index].im, step_control_q[index].mu);
      end
    end
  end

  // Shifted r g with its rounding bit and H less the rounded leak, then H less both
  always_ff @(posedge clk_i) begin
    if (form_stage_q[StageRound]) begin
      for (int index = 0; index < int'(TapCount); index++) begin
        scaled_floor_q[index].re <= scaled_q[index].re >>> scale_q[index].re.norm_shift;
        scaled_floor_q[index].im <= scaled_q[index].im >>> scale_q[index].im.norm_shift;
        scaled_round_q[index].re <= scaled_round_of(scaled_q[index].re, scale_q[index].re.norm_shift);
        scaled_round_q[index].im <= scaled_round_of(scaled_q[index].im, scale_q[index].im.norm_shift);
        leaked_q[index].re <= leaked_t'(h_q[index].re) - leaked_t'(leak_round_q[index].re);
        leaked_q[index].im <= leaked_t'(h_q[index].im) - leaked_t'(leak_round_q[index].im);
      end
    end
    if (form_stage_q[StageStep]) begin
      for (int index = 0; index < int'(TapCount); index++) begin
        unsaturated_q[index].re <= wide_t'(leaked_q[index].re) - wide_t'(scaled_floor_q[index].re) -
            wide_t'({1'b0, scaled_round_q[index].re});
        unsaturated_q[index].im <= wide_t'(leaked_q[index].im) - wide_t'(scaled_floor_q[index].im) -
            wide_t'({1'b0, scaled_round_q[index].im});
      end
    end
  end

  // Stepped taps, then the Y row rebuilt or turned, then the row move. The stages never overlap, so they are
  // written last to first, which puts the step's longer path on the multiplexer next to the register.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_set_q <= Spike;
    end else begin
      // Row move of two taps with zero fill
      for (int index = 0; index < int'(TapCount); index++) begin
        if (move_control_q[index].shift) begin
          pending_set_q[index] <= moved_of(pending_set_q, index, move_control_q[index].earlier);
        end
      end
      for (int tap = 0; tap < int'(Taps); tap++) begin
        // Unitary constraint from the stepped X row
        if (row_strobe_q[Taps+tap] && row_control_q[Taps+tap].rebuild) begin
          pending_set_q[FilterYY*Taps+tap].re <= pending_set_q[FilterXX*Taps+Taps-1-tap].re;
          pending_set_q[FilterYY*Taps+tap].im <= saturate_row(
              -row_wide_t'(pending_set_q[FilterXX*Taps+Taps-1-tap].im)
          );
        end
        if (row_strobe_q[tap] && row_control_q[tap].rebuild) begin
          pending_set_q[FilterYX*Taps+tap].re <= saturate_row(
              -row_wide_t'(pending_set_q[FilterXY*Taps+Taps-1-tap].re)
          );
          pending_set_q[FilterYX*Taps+tap].im <= pending_set_q[FilterXY*Taps+Taps-1-tap].im;
        end
      end
      for (int index = 0; index < int'(RowTaps); index++) begin
        if (row_strobe_q[index] && row_control_q[index].turn) begin
          pending_set_q[RowTaps+index].re <= saturate_row(
              row_wide_t'(pending_set_q[RowTaps+index].re) - turned_q[index].re
          );
          pending_set_q[RowTaps+index].im <= saturate_row(
              row_wide_t'(pending_set_q[RowTaps+index].im) + turned_q[index].im
          );
        end
      end
      for (int index = 0; index < int'(TapCount); index++) begin
        if (stepped_strobe_q[index]) begin
          if (step_control_q[index].hold) begin
            pending_set_q[index] <= h_q[index];
          end else if (step_control_q[index].reload) begin
            pending_set_q[index] <= Spike[index];
          end else begin
            pending_set_q[index].re <= saturate(unsaturated_q[index].re);
            pending_set_q[index].im <= saturate(unsaturated_q[index].im);
          end
        end
      end
    end
  end

  // Turn products of the Y row in two halves, their sum, then the rounded turn
  always_ff @(posedge clk_i) begin
    if (form_stage_q[StageProduct]) begin
      for (int index = 0; index < int'(RowTaps); index++) begin
        turn_parts_q[index].re <= turn_parts_of(
            row_control_q[index].dtheta, pending_set_q[RowTaps+index].im
        );
        turn_parts_q[index].im <= turn_parts_of(
            row_control_q[index].dtheta, pending_set_q[RowTaps+index].re
        );
      end
    end
    if (form_stage_q[StageTurnSum]) begin
      for (int index = 0; index < int'(RowTaps); index++) begin
        turn_q[index].re <= turn_of(turn_parts_q[index].re);
        turn_q[index].im <= turn_of(turn_parts_q[index].im);
      end
    end
    if (form_stage_q[StageTurnShift]) begin
      for (int index = 0; index < int'(RowTaps); index++) begin
        turned_q[index].re <= turned_of(turn_q[index].re, row_control_q[index].turn_shift);
        turned_q[index].im <= turned_of(turn_q[index].im, row_control_q[index].turn_shift);
      end
    end
  end

  // Row-centring decision beside the step: the limits' products by chunks of E_X and E_X E_Y, their sums,
  // rule 1 with the sum of rule 2's limit, rule 2, then the move
  always_ff @(posedge clk_i) begin
    if (form_stage_q[StageLeak]) begin
      for (int chunk = 0; chunk < 2; chunk++) begin
        limit_x_parts_q[chunk] <= limit_part_t'(centre_control_q.limit_x) *
            limit_part_t'(measure.energy_x[LimitChunk*chunk+:LimitChunk]);
      end
      for (int chunk = 0; chunk < 4; chunk++) begin
        limit_y_parts_q[chunk] <= limit_part_t'(centre_control_q.limit_y) *
            limit_part_t'(measure.energy_product[LimitChunk*chunk+:LimitChunk]);
      end
    end
    if (form_stage_q[StageScaled]) begin
      limit_x_q <= limit_x_t'(limit_x_parts_q[0]) + (limit_x_t'(limit_x_parts_q[1]) << LimitChunk);
      for (int half = 0; half < 2; half++) begin
        limit_y_halves_q[half] <= limit_x_t'(limit_y_parts_q[2*half]) +
            (limit_x_t'(limit_y_parts_q[2*half+1]) << LimitChunk);
      end
    end
    if (form_stage_q[StageRound]) begin
      rule_x_q <= (limit_x_t'(measure.moment_x_abs) << 2) > limit_x_q;
      limit_y_q <= limit_y_t'(limit_y_halves_q[0]) + (limit_y_t'(limit_y_halves_q[1]) << (2 * LimitChunk));
    end
    if (form_stage_q[StageStep]) begin
      rule_y_q <= (limit_y_t'(measure.diff_abs) << 2) > limit_y_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      move_q <= '0;
      move_control_q <= '0;
      moved_q <= 1'b0;
    end else begin
      if (form_stage_q[StageProduct]) begin
        move_q.both <= centre_control_q.allow && rule_x_q;
        move_q.y_row <= centre_control_q.allow && !rule_x_q && rule_y_q;
        move_q.earlier <= rule_x_q ? !measure.moment_x_negative : !measure.diff_negative;
      end
      for (int index = 0; index < int'(TapCount); index++) begin
        move_control_q[index].shift <= form_stage_q[StageRow] &&
            (move_q.both || (move_q.y_row && index >= int'(RowTaps)));
        move_control_q[index].earlier <= move_q.earlier;
      end
      moved_q <= form_stage_q[StageRow] && (move_q.both || move_q.y_row);
    end
  end

  assign moved_o = moved_q;

  // Assertions
`ifndef SYNTHESIS
  logic update_seen_q;
  logic formed_q;
  logic moved_in_window_q;

  // Flags of the last result, which the port only shows in its own cycle
  typedef struct packed {
    logic centre;
    logic freeze;
    logic los;
    logic reload;
    logic reinit;
  } result_flags_t;

  result_flags_t result_flags_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      moved_in_window_q <= 1'b0;
      result_flags_q <= '0;
    end else begin
      if (accept_last_i) begin
        moved_in_window_q <= 1'b0;
      end else if (moved_q) begin
        moved_in_window_q <= 1'b1;
      end
      if (result_valid_i) begin
        result_flags_q <= '{
            centre: result_i.window.settings.centre,
            freeze: result_i.window.settings.freeze,
            los: result_i.los,
            reload: result_i.reload,
            reinit: result_i.reinit
        };
      end
    end
  end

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

  // Every copy of the settings agrees with the first
  for (genvar index = 1; index < TapCount; index++) begin : g_step_copies
    a_step_copies_agree :
    assert property (@(posedge clk_i) disable iff (!rst_ni) step_control_q[index] == step_control_q[0]);
  end

  for (genvar index = 0; index < TapCount; index++) begin : g_scale_copies
    a_scale_copies_agree :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     scale_q[index].re == scale_q[0].re && scale_q[index].im == scale_q[0].re);
  end

  for (genvar index = 1; index < RowTaps; index++) begin : g_row_copies
    a_row_copies_agree :
    assert property (@(posedge clk_i) disable iff (!rst_ni) row_control_q[index] == row_control_q[0]);
  end

  a_stepped_strobes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   stepped_strobe_q == {TapCount{form_stage_q[StageStepped]}});
  a_row_strobes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   row_strobe_q == {RowTaps{form_stage_q[StageRow]}});

  // The turn product taken in halves agrees with the whole one
  for (genvar index = 0; index < RowTaps; index++) begin : g_turn_parts
    a_turn_parts :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     form_stage_q[StageTurnShift] |->
                     turn_q[index].re == row_control_q[index].dtheta * pending_set_q[RowTaps+index].im &&
                     turn_q[index].im == row_control_q[index].dtheta * pending_set_q[RowTaps+index].re);
  end

  // Row centring: the measurement is complete before the decision reads it, one move at most a window, only
  // in a window whose update steps and which has centring on, and only in the move stage
  a_measure_before_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   result_valid_i && !result_i.window.settings.freeze |-> measure_done);
  a_measure_before_move :
  assert property (@(posedge clk_i) disable iff (!rst_ni) form_stage_q != '0 |-> measure_done);
  a_form_stages_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(form_stage_q));
  a_no_start_while_forming :
  assert property (@(posedge clk_i) disable iff (!rst_ni) form_stage_q != '0 |-> !measure_start);
  a_move_in_move_stage :
  assert property (@(posedge clk_i) disable iff (!rst_ni) moved_q |-> form_stage_q[StageMove]);
  a_moved_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) moved_q |=> !moved_q);
  a_one_move_per_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni) moved_q |-> !moved_in_window_q);
  a_move_only_when_stepping :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   moved_q |-> result_flags_q.centre && !result_flags_q.freeze && !result_flags_q.los &&
                   !result_flags_q.reload && !result_flags_q.reinit);
  a_move_one_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(move_q.both && move_q.y_row));
  a_shift_reported :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   report_valid_o |-> report_q.shift == moved_in_window_q &&
                   (report_q.measured || !report_q.shift));
  a_limits_fit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   form_stage_q[StageStep] |->
                   longint'(limit_x_q) == longint'(centre_control_q.limit_x) * longint'(measure.energy_x) &&
                   longint'(limit_y_q) ==
                   longint'(centre_control_q.limit_y) * longint'(measure.energy_product));

  for (genvar index = 0; index < TapCount; index++) begin : g_move_copies
    a_move_copies_agree :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     move_control_q[index].shift == (moved_q && (move_q.both || index >= RowTaps)) &&
                     (!moved_q || move_control_q[index].earlier == move_q.earlier));
  end

  // The move shifts exactly the moved filters by two taps, fills zeros, and leaves the others alone
  for (genvar filter = 0; filter < Filters; filter++) begin : g_move_filter
    for (genvar tap = 0; tap < Taps; tap++) begin : g_move_tap
      localparam int unsigned Index = filter * Taps + tap;
      localparam int unsigned Above = (tap + MoveTaps < Taps) ? Index + MoveTaps : Index;
      localparam int unsigned Below = (tap >= MoveTaps) ? Index - MoveTaps : Index;
      cplx_acc_t expected;
      cplx_acc_t expected_q;

      always_comb begin
        expected = pending_set_q[Index];
        if (move_q.both || (move_q.y_row && filter >= int'(FilterYX))) begin
          if (move_q.earlier) begin
            expected = (tap + MoveTaps < Taps) ? pending_set_q[Above] : '0;
          end else begin
            expected = (tap >= MoveTaps) ? pending_set_q[Below] : '0;
          end
        end
      end

      // The expected value is registered here rather than taken with $past, which Verilator evaluated
      // from the wrong side of the edge for this combinational value
      always_ff @(posedge clk_i) begin
        expected_q <= expected;
      end

      a_move_result :
      assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
          form_stage_q[StageMove]
      ) |-> pending_set_q[Index] == expected_q);
    end
  end

  // The step and the turn move each part towards their sign and saturate instead of wrapping
  for (genvar index = 0; index < TapCount; index++) begin : g_saturate
    a_step_saturates :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     form_stage_q[StageStepped] && !step_control_q[index].hold &&
                     !step_control_q[index].reload |=>
                     (unsaturated_q[index].re <= wide_t'(h_q[index].re) ?
                          pending_set_q[index].re <= h_q[index].re :
                          pending_set_q[index].re >= h_q[index].re) &&
                     (unsaturated_q[index].im <= wide_t'(h_q[index].im) ?
                          pending_set_q[index].im <= h_q[index].im :
                          pending_set_q[index].im >= h_q[index].im));
  end

  // The step's scale follows P as $clog2 finds its leading one, and H less the step agrees with the whole
  // product and leak, each rounded by adding half before the shift
  function automatic scale_t scale_reference(input_power_t power, shift_t mu,
                                             int unsigned window_log);
    longint unsigned value;
    int position;
    int fraction;
    int shift;
    value = (power == '0) ? 1 : longint'(power);
    position = $clog2(value + 1) - 1;
    fraction = int'(((value << FractionWidth) >> position) & ((1 << FractionWidth) - 1));
    shift = position + int'(mu) + int'(window_log) - int'(NormShiftBase);
    return '{factor: StepFactors[fraction], norm_shift: norm_shift_t'((shift > 0) ? shift : 0)};
  endfunction

  function automatic longint rounded_reference(longint value, int unsigned shift);
    if (shift == 0) return value;
    return (value + (longint'(1) <<< (shift - 1))) >>> shift;
  endfunction

  function automatic longint step_reference(grad_t grad, acc_t leak, factor_t factor,
                                            norm_shift_t norm_shift, shift_t mu);
    return rounded_reference(longint'(grad) * longint'(factor), int'(norm_shift)) +
        rounded_reference(longint'(leak), int'(mu));
  endfunction

  // The gradient as stage 1 read it, because the port need not hold it still after that cycle
  cplx_grad_t [TapCount-1:0] grad_scaled_q;

  always_ff @(posedge clk_i) begin
    if (form_stage_q[StageLeak]) begin
      for (int index = 0; index < int'(TapCount); index++) begin
        grad_scaled_q[index] <= grad_i[index/Taps][index%Taps];
      end
    end
  end

  a_step_scale :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   result_valid_i |-> scale_d == scale_reference(
      result_i.input_power, step_shift, int'(result_i.window.window_log)
  ));

  // The product taken in halves of r agrees with the whole one
  for (genvar index = 0; index < TapCount; index++) begin : g_scaled_halves
    a_scaled_halves :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     form_stage_q[StageRound] |->
                     longint'(scaled_q[index].re) ==
                     longint'(grad_scaled_q[index].re) * longint'(scale_q[index].re.factor) &&
                     longint'(scaled_q[index].im) ==
                     longint'(grad_scaled_q[index].im) * longint'(scale_q[index].im.factor));
  end

  for (genvar index = 0; index < TapCount; index++) begin : g_step_exact
    a_step_exact :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     form_stage_q[StageStepped] |->
                     longint'(unsaturated_q[index].re) == longint'(h_q[index].re) - step_reference(
        grad_scaled_q[index].re,
        leak_q[index].re,
        scale_q[index].re.factor,
        scale_q[index].re.norm_shift,
        step_control_q[index].mu
    ) && longint'(unsaturated_q[index].im) == longint'(h_q[index].im) - step_reference(
        grad_scaled_q[index].im,
        leak_q[index].im,
        scale_q[index].im.factor,
        scale_q[index].im.norm_shift,
        step_control_q[index].mu
    ));
  end

  for (genvar index = 0; index < RowTaps; index++) begin : g_turn_saturate
    a_turn_saturates :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     form_stage_q[StageRow] && row_control_q[index].turn
                     |=> (turned_q[index].re >= 0 ? pending_set_q[RowTaps+index].re <= $past(
        pending_set_q[RowTaps+index].re
    ) : pending_set_q[RowTaps+index].re >= $past(
        pending_set_q[RowTaps+index].re
    )) && (turned_q[index].im >= 0 ? pending_set_q[RowTaps+index].im >= $past(
        pending_set_q[RowTaps+index].im
    ) : pending_set_q[RowTaps+index].im <= $past(
        pending_set_q[RowTaps+index].im
    )));
  end
`endif

endmodule
