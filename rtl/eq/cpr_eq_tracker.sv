// Carrier tracker of the adaptation subset
//
// The fourth powers of the subset pairs' differentials are summed, smoothed across beats and turned into ω
// by a CORDIC, and the phase accumulator and ω give each subset lane its angle. The fourth powers of the
// symbols derotated by that angle give each polarization its beat phase θ through a second CORDIC. Each
// recursion sits in a single stage and moves only on valid beats, which makes the result depend on beats
// rather than cycles. Stages count as in cpr_eq_error, from the symbols in stage 1 to the carrier indices in
// stage 27.
module cpr_eq_tracker
  import cpr_eq_pkg::*;
#(
    parameter cpr_eq_cfg_t CFG = CPR_EQ_CFG_DEFAULT
) (
    input logic clk_i,
    input logic rst_ni,
    input logic advance_i,
    // settings and valid of the beats in the stages that read them
    input logic ring_16qam_i,
    input logic [15:0] ring_inner_i,
    input logic [15:0] ring_outer_i,
    input logic smooth_valid_i,
    input logic [3:0] smooth_shift_i,
    input logic [SumWidth-1:0] omega_threshold_i,
    input logic omega_valid_i,
    input logic [SumWidth-1:0] theta_threshold_i,
    input logic theta_valid_i,
    // subset symbols p, X then Y
    input cpr_pkg::cplx_symbol_t [1:0][2*subset_pairs(CFG.lanes)-1:0] symbol_i,
    output cpr_pkg::cplx_symbol_t [1:0][2*subset_pairs(CFG.lanes)-1:0] symbol_o,
    output logic [1:0][2*subset_pairs(CFG.lanes)-1:0][cpr_pkg::TrigIndexWidth-1:0] carrier_index_o,
    output angle_t theta_diff_o,
    output angle_t omega_o
);

  localparam int unsigned Lanes = CFG.lanes;
  localparam int unsigned Pairs = subset_pairs(Lanes);
  localparam int unsigned Symbols = 2 * Pairs;
  localparam int unsigned Polarizations = 2;
  localparam int unsigned PolX = 0;
  localparam int unsigned PolY = 1;

  // Stages, numbered by the advance that loads them
  localparam int unsigned CordicLatency = 7;
  localparam int unsigned StageSymbol = 1;
  localparam int unsigned StageDifferential = 2;
  localparam int unsigned StageSmooth = 6;
  localparam int unsigned StageOmegaCordic = StageSmooth + CordicLatency;
  localparam int unsigned StageLaneAngle = StageOmegaCordic + 1;
  localparam int unsigned StageLaneTrig = StageLaneAngle + 1;
  localparam int unsigned StageDerotate = StageLaneTrig + 1;
  localparam int unsigned StagePhaseSquare = StageDerotate + 1;
  localparam int unsigned StagePhaseQuartic = StagePhaseSquare + 1;
  localparam int unsigned StagePhaseSum = StagePhaseQuartic + 1;
  localparam int unsigned StageThetaCordic = StagePhaseSum + CordicLatency;

  // Widths
  localparam int unsigned WideWidth = 40;
  localparam int unsigned SymbolWidth = cpr_pkg::SymbolWidth;
  localparam int unsigned DifferentialWidth = 2 * SymbolWidth + 2;
  localparam int unsigned RingWidth = 2 * SymbolWidth + 2;
  localparam int unsigned TermWidth = 12;
  localparam int unsigned SquareWidth = 2 * SymbolWidth + 2;
  localparam int unsigned QuarticProductWidth = 2 * TermWidth + 2;
  localparam int unsigned QuarticWidth = 17;
  localparam int unsigned QuarticSumWidth = QuarticWidth + $clog2(Symbols) + 1;
  localparam int unsigned LevelWidth = SumWidth + 2;
  localparam int unsigned SmoothShiftWidth = 4;
  localparam int unsigned SmoothLowWidth = 1 << SmoothShiftWidth;
  localparam int unsigned TrigIndexWidth = cpr_pkg::TrigIndexWidth;
  localparam int unsigned TrigWidth = cpr_pkg::TrigWidth;
  localparam int unsigned IndexShift = PhaseWidth - TrigIndexWidth;
  localparam int unsigned RotateShift = TrigWidth - 1;
  localparam int unsigned RotationWidth = SymbolWidth + TrigWidth + 2;

  typedef logic signed [WideWidth-1:0] wide_t;
  typedef cpr_pkg::symbol_t symbol_t;
  typedef cpr_pkg::cplx_symbol_t cplx_symbol_t;
  typedef cplx_symbol_t [Polarizations-1:0][Symbols-1:0] symbol_beat_t;
  typedef logic [Polarizations-1:0][Symbols-1:0] flag_beat_t;

  typedef logic signed [DifferentialWidth-1:0] differential_t;
  typedef logic signed [RingWidth-1:0] ring_t;
  typedef logic signed [SquareWidth-1:0] square_t;
  typedef logic signed [TermWidth-1:0] term_t;
  typedef struct packed {
    term_t re;
    term_t im;
  } cplx_term_t;
  typedef logic signed [QuarticProductWidth-1:0] quartic_product_t;
  typedef logic signed [QuarticWidth-1:0] quartic_t;
  typedef struct packed {
    quartic_t re;
    quartic_t im;
  } cplx_quartic_t;
  typedef logic signed [QuarticSumWidth-1:0] quartic_sum_t;

  typedef cpr_pkg::estimate_t estimate_t;
  typedef cpr_pkg::cplx_estimate_t cplx_estimate_t;
  typedef logic signed [SmoothWidth-1:0] smooth_t;
  typedef struct packed {
    smooth_t re;
    smooth_t im;
  } cplx_smooth_t;
  typedef logic [SmoothLowWidth-1:0] smooth_low_t;
  typedef logic [SmoothShiftWidth-1:0] smooth_shift_t;
  typedef logic [LevelWidth-1:0] level_t;

  typedef logic [PhaseWidth-1:0] phase_t;
  typedef logic [TrigIndexWidth-1:0] trig_index_t;
  typedef logic signed [TrigWidth-1:0] trig_value_t;
  typedef struct packed {
    trig_value_t c;
    trig_value_t s;
  } trig_t;
  typedef logic signed [RotationWidth-1:0] rotation_t;

  typedef struct packed {
    phase_t phase;
    angle_t omega;
  } carrier_t;

  localparam differential_t DifferentialRound = differential_t'(1) <<< (SubsetShift - 1);
  localparam int unsigned SquareShift = 7;
  localparam square_t SquareRound = square_t'(1) <<< (SquareShift - 1);
  localparam int unsigned QuarticShift = 8;
  localparam quartic_product_t QuarticRound = quartic_product_t'(1) <<< (QuarticShift - 1);
  localparam phase_t IndexRound = phase_t'(1) << (IndexShift - 1);
  localparam rotation_t RotateRound = rotation_t'(1) <<< (RotateShift - 1);

  // Arithmetic
  function automatic wide_t saturate(wide_t value, int unsigned width);
    wide_t top;
    top = (wide_t'(1) <<< (width - 1)) - wide_t'(1);
    if (value > top) begin
      return top;
    end else if (value < -top - wide_t'(1)) begin
      return -top - wide_t'(1);
    end
    return value;
  endfunction

  // w = sat(rnd(v v, 7), 12), the first half of the fourth power
  function automatic cplx_term_t square_term(cplx_symbol_t value);
    square_t re;
    square_t im;
    cplx_term_t term;
    re = square_t'(value.re) * square_t'(value.re) - square_t'(value.im) * square_t'(value.im) +
        SquareRound;
    im = ((square_t'(value.re) * square_t'(value.im)) <<< 1) + SquareRound;
    re = re >>> SquareShift;
    im = im >>> SquareShift;
    term.re = term_t'(saturate(wide_t'(re), TermWidth));
    term.im = term_t'(saturate(wide_t'(im), TermWidth));
    return term;
  endfunction

  // rnd(w w, 8), the second half
  function automatic cplx_quartic_t quartic_term(cplx_term_t term);
    quartic_product_t re;
    quartic_product_t im;
    cplx_quartic_t quartic;
    re = quartic_product_t'(term.re) * quartic_product_t'(term.re) -
        quartic_product_t'(term.im) * quartic_product_t'(term.im) + QuarticRound;
    im = ((quartic_product_t'(term.re) * quartic_product_t'(term.im)) <<< 1) + QuarticRound;
    re = re >>> QuarticShift;
    im = im >>> QuarticShift;
    quartic.re = quartic_t'(re);
    quartic.im = quartic_t'(im);
    return quartic;
  endfunction

  function automatic estimate_t saturate_sum(quartic_sum_t value);
    return estimate_t'(saturate(wide_t'(value), SumWidth));
  endfunction

  // Carries into every bit of left + right + carry_in, by a parallel prefix of generate and propagate
  // We build the carries by hand because synthesis makes a ripple chain of the whole width out of any
  // adder in the smoother's loop, a carry select included. The carry in is taken last, so it may come late.
  function automatic smooth_t prefix_carries(smooth_t left, smooth_t right, logic carry_in);
    smooth_t group_generate;
    smooth_t group_propagate;
    smooth_t carries;
    group_generate  = left & right;
    group_propagate = left ^ right;
    for (int span = 1; span < SmoothWidth; span = span * 2) begin
      for (int bit_index = SmoothWidth - 1; bit_index >= span; bit_index--) begin
        group_generate[bit_index] = group_generate[bit_index] |
            (group_propagate[bit_index] & group_generate[bit_index-span]);
        group_propagate[bit_index] = group_propagate[bit_index] & group_propagate[bit_index-span];
      end
    end
    carries = ((group_generate | (group_propagate & {SmoothWidth{carry_in}})) << 1) |
        smooth_t'(carry_in);
    return carries;
  endfunction

  // One part of F + (((E << 8) - F) >>> a), from T >>> a and the low a bits of T = E << 8
  // The shifted difference is (T >>> a) + (~F >>> a) + c, with c the carry out of the low a bits of
  // T + ~F + 1, which is T mod 2^a >= F mod 2^a. The three terms go through one carry-save layer and a
  // single carry-propagate add, and c, found beside them, enters as its carry in.
  function automatic smooth_t smooth_step(smooth_t smooth, smooth_t target_shift,
                                          smooth_low_t target_low, smooth_shift_t shift,
                                          smooth_low_t mask);
    smooth_t inverse;
    smooth_t inverse_shift;
    smooth_low_t inverse_low;
    smooth_t low_carries;
    smooth_t sum_bits;
    smooth_t carry_bits;
    inverse = ~smooth;
    inverse_shift = inverse >>> shift;
    inverse_low = ~(smooth[SmoothLowWidth-1:0] & mask);
    low_carries = prefix_carries(smooth_t'(target_low), smooth_t'(inverse_low), 1'b1);

    sum_bits = smooth ^ target_shift ^ inverse_shift;
    carry_bits = ((smooth & target_shift) | (smooth & inverse_shift) | (target_shift & inverse_shift)) <<
        1;
    return sum_bits ^ carry_bits ^ prefix_carries(
        sum_bits, carry_bits, low_carries[SmoothLowWidth]
    );
  endfunction

  // |re| + |im| >= threshold, with each magnitude as the folded value plus its sign bit
  function automatic logic reaches_threshold(cplx_estimate_t value, logic [SumWidth-1:0] threshold);
    logic [SumWidth-1:0] folded_re;
    logic [SumWidth-1:0] folded_im;
    level_t level;
    folded_re = value.re ^ {SumWidth{value.re[SumWidth-1]}};
    folded_im = value.im ^ {SumWidth{value.im[SumWidth-1]}};
    level = level_t'(folded_re) + level_t'(folded_im) + level_t'(value.re[SumWidth-1]) +
        level_t'(value.im[SumWidth-1]) - level_t'(threshold);
    return !level[LevelWidth-1];
  endfunction

  // Multiple of an angle, by a constant factor
  function automatic phase_t angle_multiple(angle_t angle, phase_t factor);
    return extend_angle(angle) * factor;
  endfunction

  function automatic phase_t extend_angle(angle_t angle);
    return phase_t'({{(PhaseWidth - AngleWidth) {angle[AngleWidth-1]}}, angle});
  endfunction

  function automatic trig_index_t phase_index(phase_t phase);
    return trig_index_t'((phase + IndexRound) >> IndexShift);
  endfunction

  // sat(rot(v, φ), 10)
  function automatic cplx_symbol_t derotate(cplx_symbol_t value, trig_t trig);
    rotation_t re;
    rotation_t im;
    cplx_symbol_t rotated;
    re = rotation_t'(value.re) * rotation_t'(trig.c) + rotation_t'(value.im) * rotation_t'(trig.s) +
        RotateRound;
    im = rotation_t'(value.im) * rotation_t'(trig.c) - rotation_t'(value.re) * rotation_t'(trig.s) +
        RotateRound;
    re = re >>> RotateShift;
    im = im >>> RotateShift;
    rotated.re = symbol_t'(saturate(wide_t'(re), SymbolWidth));
    rotated.im = symbol_t'(saturate(wide_t'(im), SymbolWidth));
    return rotated;
  endfunction

  flag_beat_t take;
  flag_beat_t take_q;
  flag_beat_t take_phase;
  cplx_symbol_t [Polarizations-1:0][Pairs-1:0] differential;
  cplx_symbol_t [Polarizations-1:0][Pairs-1:0] differential_q;
  logic [Polarizations-1:0][Pairs-1:0] pair_take_q;
  cplx_term_t [Polarizations-1:0][Pairs-1:0] freq_term_q;
  cplx_quartic_t [Polarizations-1:0][Pairs-1:0] freq_quartic;
  cplx_quartic_t [Polarizations-1:0][Pairs-1:0] freq_quartic_q;
  cplx_estimate_t freq_sum;

  cplx_smooth_t target;
  smooth_low_t smooth_mask;
  cplx_smooth_t target_shift_q;
  smooth_low_t [1:0] target_low_q;
  smooth_shift_t smooth_shift_q;
  smooth_low_t smooth_mask_q;
  cplx_smooth_t smooth_next;
  cplx_smooth_t smooth_q;
  cplx_estimate_t smooth_estimate;

  logic omega_reach_q;
  logic omega_reach;
  angle_t omega_angle;
  angle_t omega_beat;
  angle_t omega_q;
  phase_t phase_q;
  trig_index_t [Symbols-1:0] lane_index;
  trig_index_t [Symbols-1:0] lane_index_q;
  carrier_t carrier_beat_q;
  carrier_t carrier;

  trig_t [Symbols-1:0] lane_trig;
  trig_t [Symbols-1:0] lane_trig_q;
  symbol_beat_t derotated_q;
  cplx_term_t [Polarizations-1:0][Symbols-1:0] phase_term_q;
  cplx_quartic_t [Polarizations-1:0][Symbols-1:0] phase_quartic;
  cplx_quartic_t [Polarizations-1:0][Symbols-1:0] phase_quartic_q;
  cplx_estimate_t [Polarizations-1:0] phase_sum;
  cplx_estimate_t [Polarizations-1:0] phase_sum_q;
  cplx_estimate_t [Polarizations-1:0] phase_opposite;

  logic [Polarizations-1:0] theta_reach;
  logic [Polarizations-1:0] theta_reach_q;
  logic [Polarizations-1:0] theta_hold;
  angle_t [Polarizations-1:0] theta_angle;
  angle_t [Polarizations-1:0] theta_beat;
  angle_t [Polarizations-1:0] theta_q;
  trig_index_t [Polarizations-1:0][Symbols-1:0] carrier_index;
  trig_index_t [Polarizations-1:0][Symbols-1:0] carrier_index_q;
  angle_t theta_diff_q;
  angle_t omega_carrier_q;

  // Differentials and rings
  always_comb begin
    for (int pol = 0; pol < Polarizations; pol++) begin
      for (int pair = 0; pair < Pairs; pair++) begin
        differential_t re;
        differential_t im;
        cplx_symbol_t  early;
        cplx_symbol_t  late;
        early = symbol_i[pol][2*pair];
        late = symbol_i[pol][2*pair+1];
        re = differential_t'(late.re) * differential_t'(early.re) +
            differential_t'(late.im) * differential_t'(early.im) + DifferentialRound;
        im = differential_t'(late.im) * differential_t'(early.re) -
            differential_t'(late.re) * differential_t'(early.im) + DifferentialRound;
        re = re >>> SubsetShift;
        im = im >>> SubsetShift;
        differential[pol][pair].re = symbol_t'(saturate(wide_t'(re), SymbolWidth));
        differential[pol][pair].im = symbol_t'(saturate(wide_t'(im), SymbolWidth));
      end
    end
  end

  always_comb begin
    for (int pol = 0; pol < Polarizations; pol++) begin
      for (int symbol_index = 0; symbol_index < Symbols; symbol_index++) begin
        ring_t power;
        ring_t inner;
        ring_t outer;
        power = ring_t'(symbol_i[pol][symbol_index].re) * ring_t'(symbol_i[pol][symbol_index].re) +
            ring_t'(symbol_i[pol][symbol_index].im) * ring_t'(symbol_i[pol][symbol_index].im);
        inner = power - ring_t'({ring_inner_i, 4'b0000});
        outer = power - ring_t'({ring_outer_i, 4'b0000});
        take[pol][symbol_index] = !ring_16qam_i || inner[RingWidth-1] || !outer[RingWidth-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      differential_q <= differential;
      take_q <= take;
    end
  end

  // Fourth powers of the differentials
  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      for (int pol = 0; pol < Polarizations; pol++) begin
        for (int pair = 0; pair < Pairs; pair++) begin
          freq_term_q[pol][pair] <= square_term(differential_q[pol][pair]);
          pair_take_q[pol][pair] <= take_q[pol][2*pair] && take_q[pol][2*pair+1];
        end
      end
    end
  end

  always_comb begin
    for (int pol = 0; pol < Polarizations; pol++) begin
      for (int pair = 0; pair < Pairs; pair++) begin
        freq_quartic[pol][pair] = pair_take_q[pol][pair] ? quartic_term(freq_term_q[pol][pair]) :
            '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      freq_quartic_q <= freq_quartic;
    end
  end

  // Frequency sum E
  always_comb begin
    quartic_sum_t re;
    quartic_sum_t im;
    re = '0;
    im = '0;
    for (int pol = 0; pol < Polarizations; pol++) begin
      for (int pair = 0; pair < Pairs; pair++) begin
        re = re + quartic_sum_t'(freq_quartic_q[pol][pair].re);
        im = im + quartic_sum_t'(freq_quartic_q[pol][pair].im);
      end
    end
    freq_sum.re = saturate_sum(re);
    freq_sum.im = saturate_sum(im);
  end

  // Target of the smoother, shifted beside the sum
  // This leaves only the shift of F to the loop stage.
  always_comb begin
    target.re   = smooth_t'(freq_sum.re) <<< SmoothFrac;
    target.im   = smooth_t'(freq_sum.im) <<< SmoothFrac;
    smooth_mask = (smooth_low_t'(1) << smooth_shift_i) - smooth_low_t'(1);
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      target_shift_q.re <= target.re >>> smooth_shift_i;
      target_shift_q.im <= target.im >>> smooth_shift_i;
      target_low_q[0] <= target.re[SmoothLowWidth-1:0] & smooth_mask;
      target_low_q[1] <= target.im[SmoothLowWidth-1:0] & smooth_mask;
      smooth_shift_q <= smooth_shift_i;
      smooth_mask_q <= smooth_mask;
    end
  end

  // Smoother F = F + (((E << 8) - F) >>> a)
  always_comb begin
    smooth_next.re =
        smooth_step(smooth_q.re, target_shift_q.re, target_low_q[0], smooth_shift_q, smooth_mask_q);
    smooth_next.im =
        smooth_step(smooth_q.im, target_shift_q.im, target_low_q[1], smooth_shift_q, smooth_mask_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      smooth_q <= '0;
    end else if (advance_i && smooth_valid_i) begin
      smooth_q <= smooth_next;
    end
  end

  // Frequency angle
  assign smooth_estimate.re = smooth_q.re[SmoothFrac+:SumWidth];
  assign smooth_estimate.im = smooth_q.im[SmoothFrac+:SumWidth];

  cpr_cordic #(
      .OutputWidth(AngleWidth)
  ) u_omega_cordic (
      .clk_i(clk_i),
      .advance_i(advance_i),
      .estimate_i(smooth_estimate),
      .angle_o(omega_angle)
  );

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      omega_reach_q <= reaches_threshold(smooth_estimate, omega_threshold_i);
    end
  end

  cpr_pipe #(
      .Depth (CordicLatency - 1),
      .data_t(logic)
  ) u_omega_reach_pipe (
      .clk_i(clk_i),
      .advance_i(advance_i),
      .data_i(omega_reach_q),
      .data_o(omega_reach)
  );

  // ω, phase accumulator and lane angles
  assign omega_beat = omega_reach ? omega_angle : omega_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      omega_q <= '0;
      phase_q <= '0;
    end else if (advance_i && omega_valid_i) begin
      omega_q <= omega_beat;
      phase_q <= phase_q + angle_multiple(omega_beat, phase_t'(Lanes));
    end
  end

  always_comb begin
    for (int symbol_index = 0; symbol_index < Symbols; symbol_index++) begin
      lane_index[symbol_index] =
          phase_index(phase_q + angle_multiple(omega_beat, phase_t'(subset_lane(symbol_index))));
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      lane_index_q <= lane_index;
      carrier_beat_q.phase <= phase_q;
      carrier_beat_q.omega <= omega_beat;
    end
  end

  // Derotation by the lane angle
  for (genvar symbol_index = 0; symbol_index < Symbols; symbol_index++) begin : g_lane_trig
    cpr_sincos u_sincos (
        .index_i(lane_index_q[symbol_index]),
        .cos_o  (lane_trig[symbol_index].c),
        .sin_o  (lane_trig[symbol_index].s)
    );
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      lane_trig_q <= lane_trig;
    end
  end

  cpr_pipe #(
      .Depth (StageLaneTrig - StageSymbol),
      .data_t(symbol_beat_t)
  ) u_symbol_pipe (
      .clk_i(clk_i),
      .advance_i(advance_i),
      .data_i(symbol_i),
      .data_o(symbol_o)
  );

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      for (int pol = 0; pol < Polarizations; pol++) begin
        for (int symbol_index = 0; symbol_index < Symbols; symbol_index++) begin
          derotated_q[pol][symbol_index] <=
              derotate(symbol_o[pol][symbol_index], lane_trig_q[symbol_index]);
        end
      end
    end
  end

  // Fourth powers of the derotated symbols
  cpr_pipe #(
      .Depth (StagePhaseSquare - StageDifferential),
      .data_t(flag_beat_t)
  ) u_take_pipe (
      .clk_i(clk_i),
      .advance_i(advance_i),
      .data_i(take_q),
      .data_o(take_phase)
  );

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      for (int pol = 0; pol < Polarizations; pol++) begin
        for (int symbol_index = 0; symbol_index < Symbols; symbol_index++) begin
          phase_term_q[pol][symbol_index] <= square_term(derotated_q[pol][symbol_index]);
        end
      end
    end
  end

  always_comb begin
    for (int pol = 0; pol < Polarizations; pol++) begin
      for (int symbol_index = 0; symbol_index < Symbols; symbol_index++) begin
        phase_quartic[pol][symbol_index] = take_phase[pol][symbol_index] ?
            quartic_term(phase_term_q[pol][symbol_index]) : '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      phase_quartic_q <= phase_quartic;
    end
  end

  // Beat phase sums S
  always_comb begin
    for (int pol = 0; pol < Polarizations; pol++) begin
      quartic_sum_t re;
      quartic_sum_t im;
      re = '0;
      im = '0;
      for (int symbol_index = 0; symbol_index < Symbols; symbol_index++) begin
        re = re + quartic_sum_t'(phase_quartic_q[pol][symbol_index].re);
        im = im + quartic_sum_t'(phase_quartic_q[pol][symbol_index].im);
      end
      phase_sum[pol].re = saturate_sum(re);
      phase_sum[pol].im = saturate_sum(im);
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      phase_sum_q <= phase_sum;
    end
  end

  // Beat phase, the angle of -S
  // The sums stay above -2^19, so the negation fits the CORDIC's input.
  for (genvar pol = 0; pol < Polarizations; pol++) begin : g_theta
    assign phase_opposite[pol].re = -phase_sum_q[pol].re;
    assign phase_opposite[pol].im = -phase_sum_q[pol].im;

    cpr_cordic #(
        .OutputWidth(AngleWidth)
    ) u_theta_cordic (
        .clk_i(clk_i),
        .advance_i(advance_i),
        .estimate_i(phase_opposite[pol]),
        .angle_o(theta_angle[pol])
    );

    assign theta_reach[pol] = reaches_threshold(phase_sum_q[pol], theta_threshold_i);
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      theta_reach_q <= theta_reach;
    end
  end

  cpr_pipe #(
      .Depth (CordicLatency - 1),
      .data_t(logic [Polarizations-1:0])
  ) u_theta_reach_pipe (
      .clk_i(clk_i),
      .advance_i(advance_i),
      .data_i(theta_reach_q),
      .data_o(theta_hold)
  );

  cpr_pipe #(
      .Depth (StageThetaCordic - StageLaneAngle),
      .data_t(carrier_t)
  ) u_carrier_pipe (
      .clk_i(clk_i),
      .advance_i(advance_i),
      .data_i(carrier_beat_q),
      .data_o(carrier)
  );

  // θ and the carrier phase of every subset symbol
  always_comb begin
    for (int pol = 0; pol < Polarizations; pol++) begin
      theta_beat[pol] = theta_hold[pol] ? theta_angle[pol] : theta_q[pol];
      for (int symbol_index = 0; symbol_index < Symbols; symbol_index++) begin
        carrier_index[pol][symbol_index] = phase_index(
          carrier.phase + angle_multiple(
            carrier.omega, phase_t'(subset_lane(symbol_index))
          ) + extend_angle(
            theta_beat[pol])
        );
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      theta_q <= '0;
    end else if (advance_i && theta_valid_i) begin
      theta_q <= theta_beat;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      carrier_index_q <= carrier_index;
      theta_diff_q <= theta_beat[PolX] - theta_beat[PolY];
      omega_carrier_q <= carrier.omega;
    end
  end

  assign carrier_index_o = carrier_index_q;
  assign theta_diff_o = theta_diff_q;
  assign omega_o = omega_carrier_q;

  // Assertions
`ifndef SYNTHESIS
  a_smoother_fits_estimate :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (smooth_q.re >>> SmoothFrac) == smooth_t'(smooth_estimate.re) &&
      (smooth_q.im >>> SmoothFrac) == smooth_t'(smooth_estimate.im));
  a_phase_sum_negates :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $isunknown(
      phase_sum_q
  ) || phase_sum_q[PolX].re != {1'b1, (SumWidth - 1)'(0)} && phase_sum_q[PolX].im !=
      {1'b1, (SumWidth - 1)'(0)} && phase_sum_q[PolY].re != {1'b1, (SumWidth - 1)'(0)} &&
      phase_sum_q[PolY].im != {1'b1, (SumWidth - 1)'(0)});
  a_smoother_holds_on_bubble :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(advance_i && smooth_valid_i) |=> $stable(
      smooth_q
  ));
  a_phase_holds_on_bubble :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(advance_i && omega_valid_i) |=> $stable(
      {omega_q, phase_q}
  ));
  a_theta_holds_on_bubble :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(advance_i && theta_valid_i) |=> $stable(
      theta_q
  ));
`endif

endmodule
