// Frequency error estimator and signal detector of the frequency loop
//
// Each joint term of a beat is multiplied by the conjugate of the one before it and the products are summed
// exactly into the differential sum E, whose magnitude decides whether the beat carries signal. E is then
// normalized to 20 bits and a vectoring CORDIC takes its arg as a 16-bit angle, which the loop gain scales
// into the update of the frequency offset. A restarted beat pairs its lane 0 with zero.
module cpr_freq_est #(
    parameter cpr_pkg::cpr_cfg_t CFG = cpr_pkg::CPR_CFG_DEFAULT,
    parameter type info_t = cpr_beat_pkg::info_t
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           advance_i,
    input  cpr_pkg::settings_t                             settings_i,
    input  info_t                                          info_i,
    input  cpr_pkg::cplx_term_t [           CFG.lanes-1:0] term_i,
    output logic                                           update_valid_o,
    output logic signed         [cpr_pkg::UpdateWidth-1:0] update_o,
    output logic                                           signal_o,
    output logic                                           signal_present_o
);

  import cpr_pkg::*;

  localparam int unsigned Lanes = CFG.lanes;

  // Stage numbers, counted in registers from the input
  localparam int unsigned StageProduct = 1;
  localparam int unsigned StageSum = 2;
  localparam int unsigned StageSignal = 3;
  localparam int unsigned StageAngle = 10;
  localparam int unsigned StageUpdate = 11;

  localparam int unsigned ProductWidth = 2 * TermWidth + 1;
  localparam int unsigned SumWidth = ProductWidth + $clog2(Lanes);
  localparam int unsigned MagnitudeWidth = SumWidth + 1;
  localparam int unsigned NormWidth = 20;
  localparam int unsigned ShiftWidth = $clog2(SumWidth - NormWidth + 2);
  localparam int unsigned TurnWidth = 16;
  localparam int unsigned ThresholdShift = 12;
  localparam int unsigned GainWidth = $bits(settings_i.loop_gain);

  typedef logic signed [ProductWidth-1:0] product_t;
  typedef logic signed [SumWidth-1:0] sum_t;
  typedef logic [MagnitudeWidth-1:0] magnitude_t;
  typedef logic signed [NormWidth-1:0] norm_t;
  typedef logic [ShiftWidth-1:0] shift_t;
  typedef logic [TurnWidth-1:0] turn_t;
  typedef logic signed [UpdateWidth-1:0] update_t;

  typedef struct packed {
    product_t re;
    product_t im;
  } cplx_product_t;

  typedef struct packed {
    sum_t re;
    sum_t im;
  } cplx_sum_t;

  typedef struct packed {
    norm_t re;
    norm_t im;
  } cplx_norm_t;

  // Estimator settings of one beat
  typedef struct packed {
    logic loop_enable;
    logic [GainWidth-1:0] loop_gain;
    logic [SignalWidth-1:0] signal_threshold;
  } loop_set_t;

  // Per-beat control carried beside the datapath
  typedef struct packed {
    loop_set_t set;
    logic signal;
  } beat_control_t;

  // U(n) conj(U(n - 1))
  function automatic cplx_product_t differential(cplx_term_t current, cplx_term_t previous);
    cplx_product_t product;
    product.re = product_t'(current.re) * product_t'(previous.re) +
        product_t'(current.im) * product_t'(previous.im);
    product.im = product_t'(current.im) * product_t'(previous.re) -
        product_t'(current.re) * product_t'(previous.im);
    return product;
  endfunction

  function automatic magnitude_t magnitude(sum_t value);
    return value[SumWidth-1] ? -magnitude_t'(value) : magnitude_t'(value);
  endfunction

  // Bits of the larger magnitude above NormWidth - 1, taken from the OR of both magnitudes
  function automatic shift_t norm_shift(magnitude_t either);
    shift_t amount;
    amount = '0;
    for (int unsigned bit_index = NormWidth - 1; bit_index < MagnitudeWidth; bit_index++) begin
      if (either[bit_index]) begin
        amount = shift_t'(bit_index - (NormWidth - 2));
      end
    end
    return amount;
  endfunction

  // mu e / 4: 2e, e, or rnd(e, gain - 1)
  function automatic update_t scale(turn_t angle, logic [GainWidth-1:0] gain);
    update_t error;
    update_t half;
    error = update_t'(signed'(angle));
    if (gain == '0) begin
      return error <<< 1;
    end
    half = (gain > GainWidth'(1)) ? update_t'(1) << (gain - GainWidth'(2)) : '0;
    return (error + half) >>> (gain - GainWidth'(1));
  endfunction

  logic unused_inputs;

  logic [StageUpdate:1] valid_q;
  beat_control_t control_q[StageUpdate];

  loop_set_t set_q;
  loop_set_t beat_set;

  cplx_term_t last_term_q;
  cplx_term_t previous_term;
  cplx_product_t [Lanes-1:0] product_d;
  cplx_product_t [Lanes-1:0] product_q;

  cplx_sum_t sum_d;
  cplx_sum_t sum_q;

  magnitude_t magnitude_re;
  magnitude_t magnitude_im;
  magnitude_t threshold;
  logic signal_d;
  logic signal_present_q;
  shift_t norm_amount;
  cplx_norm_t norm_d;
  cplx_norm_t norm_q;

  turn_t angle_q;

  update_t update_d;
  update_t update_q;

  // Only the loop settings and the beat's valid, switch and restart bits are used here
  assign unused_inputs = ^{info_i, settings_i};

  // Settings in force for the entering beat
  always_comb begin
    beat_set = set_q;
    if (info_i.valid && info_i.est_switch) begin
      beat_set.loop_enable = settings_i.loop_enable;
      beat_set.loop_gain = settings_i.loop_gain;
      beat_set.signal_threshold = settings_i.signal_threshold;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_q <= '{
          loop_enable: SettingsReset.loop_enable,
          loop_gain: SettingsReset.loop_gain,
          signal_threshold: SettingsReset.signal_threshold
      };
    end else if (advance_i && info_i.valid) begin
      set_q <= beat_set;
    end
  end

  // Beat valid and control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (advance_i) begin
      valid_q <= {valid_q[StageUpdate-1:1], info_i.valid};
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      control_q[StageProduct-1] <= '{set: beat_set, signal: 1'b0};
      for (int unsigned stage = 1; stage < StageUpdate; stage++) begin
        control_q[stage] <= control_q[stage-1];
      end
      control_q[StageSignal-1].signal <= signal_d;
    end
  end

  // Stage 1: differential products, lane 0 against the last lane of the previous beat
  assign previous_term = (info_i.valid && info_i.restart) ? '0 : last_term_q;

  always_comb begin
    for (int unsigned k = 0; k < Lanes; k++) begin
      product_d[k] = differential(term_i[k], (k == 0) ? previous_term : term_i[k-1]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_term_q <= '0;
    end else if (advance_i && info_i.valid) begin
      last_term_q <= term_i[Lanes-1];
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      product_q <= product_d;
    end
  end

  // Stage 2: exact differential sum
  always_comb begin
    sum_d = '0;
    for (int unsigned k = 0; k < Lanes; k++) begin
      sum_d.re += sum_t'(product_q[k].re);
      sum_d.im += sum_t'(product_q[k].im);
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      sum_q <= sum_d;
    end
  end

  // Stage 3: signal flag and normalization
  assign magnitude_re = magnitude(sum_q.re);
  assign magnitude_im = magnitude(sum_q.im);
  assign threshold = magnitude_t'(control_q[StageSum-1].set.signal_threshold) << ThresholdShift;
  assign signal_d = magnitude_re + magnitude_im >= threshold;
  assign norm_amount = norm_shift(magnitude_re | magnitude_im);
  assign norm_d.re = norm_t'(sum_q.re >>> norm_amount);
  assign norm_d.im = norm_t'(sum_q.im >>> norm_amount);

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      norm_q <= norm_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      signal_present_q <= 1'b0;
    end else if (advance_i && valid_q[StageSum]) begin
      signal_present_q <= signal_d;
    end
  end

  assign signal_o = control_q[StageSignal-1].signal;
  assign signal_present_o = signal_present_q;

  // Stages 4 to 10: arg of E as a 16-bit angle, not rounded
  cpr_cordic #(
      .OutputWidth(TurnWidth)
  ) u_cordic (
      .clk_i(clk_i),
      .advance_i(advance_i),
      .estimate_i(cplx_estimate_t'(norm_q)),
      .angle_o(angle_q)
  );

  // Stage 11: gain, and no update with the loop off or without signal
  assign update_d = (control_q[StageAngle-1].set.loop_enable && control_q[StageAngle-1].signal) ?
      scale(
      angle_q, control_q[StageAngle-1].set.loop_gain
  ) : '0;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      update_q <= update_d;
    end
  end

  // One update per beat, in a cycle in which the pipeline advances
  assign update_valid_o = advance_i && valid_q[StageUpdate];
  assign update_o = update_q;

  // Assertions
`ifndef SYNTHESIS
  a_stages :
  assert property (@(posedge clk_i)
      StageSignal == FreqEstSignalDelay && StageUpdate <= FreqEstUpdateDelay &&
      NormWidth == EstimateWidth);

  a_state_only_on_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(advance_i && info_i.valid) |=> $stable(
      last_term_q
  ) && $stable(
      set_q
  ));

  a_signal_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !advance_i |=> $stable(signal_o));

  a_normalized_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[StageSum] |-> norm_amount <= shift_t'(SumWidth - NormWidth + 1));

  a_update_zero_when_off :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      update_valid_o && !control_q[StageUpdate-1].set.loop_enable |-> update_o == '0);
`endif

endmodule
