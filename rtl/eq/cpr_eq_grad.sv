// The correlator sums the gradients, powers and X-Y correlations of the adaptation subset over a window,
// with the input samples delayed until the errors of their beat arrive. Three stages form the products per
// lane pair, add them over the pairs and add the total to the window sums, which the first beat of a window
// restarts. After the last beat we scale the sums by the window length and take the loss-of-signal, floor and
// degeneracy decisions in four more stages, with wide products and sums split in halves to fit the clock.
module cpr_eq_grad #(
    parameter cpr_eq_pkg::cpr_eq_cfg_t CFG = cpr_eq_pkg::CPR_EQ_CFG_DEFAULT
) (
    input logic clk_i,
    input logic rst_ni,
    input logic advance_i,
    input cpr_eq_pkg::window_settings_t window_i,
    input cpr_eq_pkg::info_t samples_info_i,
    input cpr_eq_pkg::cplx8_t [2*CFG.lanes+CFG.taps-3:0] x_i,
    input cpr_eq_pkg::cplx8_t [2*CFG.lanes+CFG.taps-3:0] y_i,
    input cpr_eq_pkg::info_t info_i,
    input cpr_eq_pkg::cplx_error_t [2*cpr_eq_pkg::subset_pairs(CFG.lanes)-1:0] error_x_i,
    input cpr_eq_pkg::cplx_error_t [2*cpr_eq_pkg::subset_pairs(CFG.lanes)-1:0] error_y_i,
    input cpr_eq_pkg::cplx8_t [2*cpr_eq_pkg::subset_pairs(CFG.lanes)-1:0] out_x_i,
    input cpr_eq_pkg::cplx8_t [2*cpr_eq_pkg::subset_pairs(CFG.lanes)-1:0] out_y_i,
    input cpr_eq_pkg::angle_t theta_diff_i,
    input cpr_eq_pkg::angle_t omega_i,
    input logic moved_i,
    output logic result_valid_o,
    output cpr_eq_pkg::window_result_t result_o,
    output cpr_eq_pkg::cplx_grad_t [cpr_eq_pkg::Filters-1:0][CFG.taps-1:0] grad_o
);

  import cpr_eq_pkg::*;

  localparam int unsigned Lanes = CFG.lanes;
  localparam int unsigned Taps = CFG.taps;
  localparam int unsigned Pairs = subset_pairs(Lanes);
  localparam int unsigned SubsetLanes = 2 * Pairs;
  localparam int unsigned PairSamples = Taps + 2;
  localparam int unsigned PairStride = 2 * SubsetSpacing;
  localparam int unsigned Delay = LatencyFir + LatencyError;
  localparam int unsigned PairSumBits = $clog2(Pairs);

  // Pair terms, four 8x8 products per part or up to eight squares
  localparam int unsigned PairWidth = 2 * SampleWidth + 2;
  localparam int unsigned SubsetSumWidth = PairWidth + PairSumBits;

  // A window mean of an output power or correlation is at most SubsetLanes 2^15, and of the input power,
  // which counts both polarizations, twice that
  localparam int unsigned MeanWidth = $clog2(SubsetLanes) + 2 * SampleWidth;
  localparam int unsigned InputMeanWidth = MeanWidth + 1;
  localparam int unsigned CorrMeanWidth = MeanWidth + 1;
  localparam int unsigned SquareWidth = 2 * CorrMeanWidth;
  localparam int unsigned NormShift = 8;
  localparam int unsigned CompareWidth = SquareWidth + 1 + NormShift;
  localparam int unsigned ThresholdWidth = $bits(window_i.settings.los_threshold);
  localparam int unsigned LimitWidth = (InputMeanWidth > ThresholdWidth) ? InputMeanWidth : ThresholdWidth;
  localparam int unsigned InputCapWidth =
      (InputMeanWidth > InputPowerWidth) ? InputMeanWidth : InputPowerWidth + 1;

  // Squares of a mean correlation part, from its high and low halves
  localparam int unsigned SplitLow = CorrMeanWidth / 2;
  localparam int unsigned SplitHigh = CorrMeanWidth - SplitLow;
  localparam int unsigned HighSquareWidth = 2 * SplitHigh;
  localparam int unsigned MixedWidth = SplitHigh + SplitLow + 1;
  localparam int unsigned LowSquareWidth = 2 * SplitLow;

  // Sum of the six terms of a square, as a low half with its carry and a high half
  localparam int unsigned SquareTerms = 6;
  localparam int unsigned SquareSplit = SquareWidth / 2;
  localparam int unsigned SquareLowWidth = SquareSplit + $clog2(SquareTerms);

  // Degeneracy limit RHO P_X P_Y, from the products of the halves of P_X and P_Y
  localparam int unsigned RhoWidth = $bits(window_i.settings.rho);
  localparam int unsigned PowerSplit = MeanWidth / 2;
  localparam int unsigned PowerHalfWidth = MeanWidth - PowerSplit;
  localparam int unsigned RhoPowerWidth = RhoWidth + PowerHalfWidth;
  localparam int unsigned LimitPartWidth = RhoPowerWidth + PowerHalfWidth;
  localparam int unsigned LimitTerms = 4;
  localparam int unsigned LimitSplit = CompareWidth / 2;
  localparam int unsigned LimitCarryWidth = $clog2(LimitTerms);
  localparam int unsigned LimitLowWidth = LimitSplit + LimitCarryWidth;
  localparam int unsigned LimitHighWidth = CompareWidth - LimitSplit;

  typedef enum int unsigned {
    LagZero,
    LagPlus,
    LagMinus,
    Lags
  } lag_e;

  typedef cplx8_t [Pairs-1:0][PairSamples-1:0] pair_samples_t;
  typedef struct packed {
    pair_samples_t x;
    pair_samples_t y;
  } subset_samples_t;

  typedef logic signed [PairWidth-1:0] pair_t;
  typedef struct packed {
    pair_t re;
    pair_t im;
  } cplx_pair_t;
  typedef logic [PairWidth-1:0] pair_power_t;

  typedef logic signed [SubsetSumWidth-1:0] subset_t;
  typedef struct packed {
    subset_t re;
    subset_t im;
  } cplx_subset_t;
  typedef logic [SubsetSumWidth-1:0] subset_power_t;

  typedef logic [PowerWidth-1:0] power_t;
  typedef logic signed [ThetaSumWidth-1:0] theta_sum_t;
  typedef logic [MeanWidth-1:0] mean_t;
  typedef logic [InputMeanWidth-1:0] input_mean_t;
  typedef logic signed [CorrMeanWidth-1:0] corr_mean_t;
  typedef struct packed {
    corr_mean_t re;
    corr_mean_t im;
  } cplx_corr_mean_t;
  typedef logic [SquareWidth-1:0] square_t;
  typedef struct packed {
    logic [HighSquareWidth-1:0] high;
    logic signed [MixedWidth-1:0] mixed;
    logic [LowSquareWidth-1:0] low;
  } square_parts_t;
  typedef struct packed {
    square_parts_t re;
    square_parts_t im;
  } cplx_square_parts_t;
  typedef square_t [SquareTerms-1:0] square_terms_t;
  typedef logic [SquareLowWidth-1:0] square_low_t;
  typedef logic [SquareWidth-SquareSplit-1:0] square_high_t;
  typedef logic [PowerHalfWidth-1:0] power_half_t;
  typedef logic [RhoPowerWidth-1:0] rho_power_t;
  typedef logic [LimitPartWidth-1:0] limit_part_t;
  typedef logic [CompareWidth-1:0] compare_t;
  typedef logic [LimitLowWidth-1:0] limit_low_t;
  typedef logic [LimitHighWidth-1:0] limit_high_t;
  typedef logic signed [LimitHighWidth:0] limit_diff_t;
  typedef logic [LimitWidth-1:0] limit_t;

  typedef enum int unsigned {
    PowerError,
    PowerInput,
    PowerX,
    PowerY,
    Powers
  } power_e;

  // Terms of one beat, per pair and then over the subset
  typedef struct packed {
    cplx_pair_t [Filters-1:0][Taps-1:0] grad;
    pair_power_t [Powers-1:0] power;
    cplx_pair_t [Lags-1:0] corr;
  } pair_terms_t;

  typedef struct packed {
    cplx_subset_t [Filters-1:0][Taps-1:0] grad;
    subset_power_t [Powers-1:0] power;
    cplx_subset_t [Lags-1:0] corr;
  } subset_terms_t;

  typedef struct packed {
    info_t  info;
    angle_t theta_diff;
    angle_t omega;
  } beat_tag_t;

  function automatic cplx_pair_t correlate_pair(cplx8_t error_first, cplx8_t sample_first,
                                                cplx8_t error_second, cplx8_t sample_second);
    cplx_pair_t value;
    value.re = error_first.re * sample_first.re + error_first.im * sample_first.im +
        error_second.re * sample_second.re + error_second.im * sample_second.im;
    value.im = error_first.im * sample_first.re - error_first.re * sample_first.im +
        error_second.im * sample_second.re - error_second.re * sample_second.im;
    return value;
  endfunction

  function automatic pair_power_t power_pair(cplx8_t first, cplx8_t second);
    pair_t value;
    value = first.re * first.re + first.im * first.im + second.re * second.re +
        second.im * second.im;
    return pair_power_t'(value);
  endfunction

  function automatic cplx8_t as_cplx8(cplx_error_t value);
    return cplx8_t'(value);
  endfunction

  // A part is high 2^SplitLow + low, with the low half unsigned
  function automatic square_parts_t square_parts(corr_mean_t value);
    square_parts_t parts;
    logic signed [SplitHigh-1:0] high;
    logic signed [SplitLow:0] low;
    high = value[CorrMeanWidth-1:SplitLow];
    low = {1'b0, value[SplitLow-1:0]};
    parts.high = HighSquareWidth'(high * high);
    parts.mixed = MixedWidth'(high * low);
    parts.low = LowSquareWidth'(value[SplitLow-1:0] * value[SplitLow-1:0]);
    return parts;
  endfunction

  function automatic square_terms_t square_terms(cplx_square_parts_t parts);
    square_terms_t terms;
    terms[0] = square_t'(parts.re.high) << (2 * SplitLow);
    terms[1] = square_t'(parts.re.mixed) << (SplitLow + 1);
    terms[2] = square_t'(parts.re.low);
    terms[3] = square_t'(parts.im.high) << (2 * SplitLow);
    terms[4] = square_t'(parts.im.mixed) << (SplitLow + 1);
    terms[5] = square_t'(parts.im.low);
    return terms;
  endfunction

  function automatic power_half_t power_half(mean_t value, int unsigned half);
    return (half == 0) ? power_half_t'(value[PowerSplit-1:0]) :
        power_half_t'(value[MeanWidth-1:PowerSplit]);
  endfunction

  subset_samples_t window_now;
  subset_samples_t window_delayed;

  beat_tag_t tag_now;
  beat_tag_t pair_tag_q;
  beat_tag_t subset_tag_q;

  pair_terms_t [Pairs-1:0] pair_terms;
  pair_terms_t [Pairs-1:0] pair_terms_q;
  subset_terms_t subset_terms;
  subset_terms_t subset_terms_q;

  cplx_grad_t [Filters-1:0][Taps-1:0] grad_sum_q;
  power_t [Powers-1:0] power_sum_q;
  cplx_corr_t [Lags-1:0] corr_sum_q;
  theta_sum_t theta_sum_q;
  angle_t omega_last_q;
  window_settings_t window_q;
  logic window_done_q;

  window_settings_t window_result_q;
  cplx_grad_t [Filters-1:0][Taps-1:0] grad_q;
  power_t error_power_q;
  angle_t omega_q;
  logic signed [AngleWidth-1:0] dtheta_q;
  input_mean_t input_mean_q;
  mean_t power_x_mean_q;
  mean_t power_y_mean_q;
  cplx_corr_mean_t [Lags-1:0] corr_mean_q;
  logic scaled_q;

  // The keep attribute stops synthesis from merging this copy with the one in window_result_q.
  (* keep *) logic [RhoWidth-1:0] rho_q;

  cplx_square_parts_t [Lags-1:0] corr_parts_q;
  rho_power_t [1:0] rho_power_q;
  logic los_q;
  logic low_q;
  logic split_q;

  square_low_t [Lags-1:0] corr_low;
  square_high_t [Lags-1:0] corr_high;
  square_low_t [Lags-1:0] corr_low_q;
  square_high_t [Lags-1:0] corr_high_q;
  limit_part_t [1:0][1:0] limit_parts_q;
  logic squared_q;

  square_t [Lags-1:0] corr_square_q;
  limit_low_t limit_low;
  limit_high_t limit_high;
  limit_low_t limit_low_q;
  limit_high_t limit_high_q;
  logic weighed_q;

  logic reinit_last_q;
  logic result_valid_q;
  window_result_t result_q;

  // Input windows of the subset pairs
  for (genvar pair = 0; pair < Pairs; pair++) begin : g_pair_window
    for (genvar sample = 0; sample < PairSamples; sample ++) begin : g_sample
      assign window_now.x[pair][sample] = x_i[PairStride*pair+sample];
      assign window_now.y[pair][sample] = y_i[PairStride*pair+sample];
    end
  end

  cpr_pipe #(
      .Depth (Delay),
      .data_t(subset_samples_t)
  ) u_window_delay (
      .clk_i    (clk_i),
      .advance_i(advance_i),
      .data_i   (window_now),
      .data_o   (window_delayed)
  );

  assign tag_now = '{info: info_i, theta_diff: theta_diff_i, omega: omega_i};

  // Stage 1, products per pair
  for (genvar pair = 0; pair < Pairs; pair++) begin : g_pair
    localparam int unsigned First = 2 * pair;
    localparam int unsigned Second = 2 * pair + 1;

    for (genvar filter = 0; filter < Filters; filter++) begin : g_filter
      localparam bit ErrorY = (filter / 2) == 1;
      localparam bit SampleY = (filter % 2) == 1;

      for (genvar tap = 0; tap < Taps; tap++) begin : g_tap
        cplx8_t error_first;
        cplx8_t error_second;
        cplx8_t sample_first;
        cplx8_t sample_second;

        assign error_first = as_cplx8(ErrorY ? error_y_i[First] : error_x_i[First]);
        assign error_second = as_cplx8(ErrorY ? error_y_i[Second] : error_x_i[Second]);
        // Lane 6i reads elements 0 to N-1 of the pair's samples, lane 6i+1 elements 2 to N+1
        assign sample_first = SampleY ? window_delayed.y[pair][Taps-1-tap] :
            window_delayed.x[pair][Taps-1-tap];
        assign sample_second = SampleY ? window_delayed.y[pair][Taps+1-tap] :
            window_delayed.x[pair][Taps+1-tap];
        assign pair_terms[pair].grad[filter][tap] = correlate_pair(
            error_first, sample_first, error_second, sample_second
        );
      end
    end

    assign pair_terms[pair].power[PowerError] = power_pair(
        as_cplx8(error_x_i[First]), as_cplx8(error_x_i[Second])
    ) + power_pair(
        as_cplx8(error_y_i[First]), as_cplx8(error_y_i[Second])
    );
    assign pair_terms[pair].power[PowerInput] = power_pair(
        window_delayed.x[pair][Taps-1], window_delayed.x[pair][Taps+1]
    ) + power_pair(
        window_delayed.y[pair][Taps-1], window_delayed.y[pair][Taps+1]
    );
    assign pair_terms[pair].power[PowerX] = power_pair(out_x_i[First], out_x_i[Second]);
    assign pair_terms[pair].power[PowerY] = power_pair(out_y_i[First], out_y_i[Second]);

    assign pair_terms[pair].corr[LagZero] = correlate_pair(
        out_x_i[First], out_y_i[First], out_x_i[Second], out_y_i[Second]
    );
    assign pair_terms[pair].corr[LagPlus] = correlate_pair(
        out_x_i[Second], out_y_i[First], cplx8_t'('0), cplx8_t'('0)
    );
    assign pair_terms[pair].corr[LagMinus] = correlate_pair(
        out_x_i[First], out_y_i[Second], cplx8_t'('0), cplx8_t'('0)
    );
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      pair_terms_q <= pair_terms;
    end
  end

  // Stage 2, sums over the subset
  always_comb begin
    subset_terms = '0;
    for (int pair = 0; pair < Pairs; pair++) begin
      for (int filter = 0; filter < Filters; filter++) begin
        for (int tap = 0; tap < Taps; tap++) begin
          subset_terms.grad[filter][tap].re += subset_t'(pair_terms_q[pair].grad[filter][tap].re);
          subset_terms.grad[filter][tap].im += subset_t'(pair_terms_q[pair].grad[filter][tap].im);
        end
      end
      for (int index = 0; index < Powers; index++) begin
        subset_terms.power[index] += subset_power_t'(pair_terms_q[pair].power[index]);
      end
      for (int lag = 0; lag < Lags; lag++) begin
        subset_terms.corr[lag].re += subset_t'(pair_terms_q[pair].corr[lag].re);
        subset_terms.corr[lag].im += subset_t'(pair_terms_q[pair].corr[lag].im);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      subset_terms_q <= subset_terms;
    end
  end

  // Beat tags of stages 1 and 2
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_tag_q   <= '0;
      subset_tag_q <= '0;
    end else if (advance_i) begin
      pair_tag_q   <= tag_now;
      subset_tag_q <= pair_tag_q;
    end
  end

  // Stage 3, window sums
  always_ff @(posedge clk_i) begin
    if (advance_i && subset_tag_q.info.valid) begin
      for (int filter = 0; filter < Filters; filter++) begin
        for (int tap = 0; tap < Taps; tap++) begin
          grad_sum_q[filter][tap].re <= (subset_tag_q.info.first ? '0 : grad_sum_q[filter][tap].re) +
              grad_t'(subset_terms_q.grad[filter][tap].re);
          grad_sum_q[filter][tap].im <= (subset_tag_q.info.first ? '0 : grad_sum_q[filter][tap].im) +
              grad_t'(subset_terms_q.grad[filter][tap].im);
        end
      end
      for (int index = 0; index < Powers; index++) begin
        power_sum_q[index] <= (subset_tag_q.info.first ? '0 : power_sum_q[index]) +
            power_t'(subset_terms_q.power[index]);
      end
      for (int lag = 0; lag < Lags; lag++) begin
        corr_sum_q[lag].re <= (subset_tag_q.info.first ? '0 : corr_sum_q[lag].re) +
            corr_t'(subset_terms_q.corr[lag].re);
        corr_sum_q[lag].im <= (subset_tag_q.info.first ? '0 : corr_sum_q[lag].im) +
            corr_t'(subset_terms_q.corr[lag].im);
      end
      theta_sum_q <= (subset_tag_q.info.first ? '0 : theta_sum_q) +
          theta_sum_t'(subset_tag_q.theta_diff);
      omega_last_q <= subset_tag_q.omega;
    end
  end

  // Window settings, taken as the first beat is summed
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q      <= '0;
      window_done_q <= 1'b0;
    end else if (advance_i) begin
      if (subset_tag_q.info.valid && subset_tag_q.info.first) begin
        window_q <= window_i;
      end
      window_done_q <= subset_tag_q.info.valid && subset_tag_q.info.last;
    end
  end

  // Stage 4, window totals and means
  // We copy all that the decisions and the tap bank need here, because the first beat of the next window is
  // summed at the same edge.
  always_ff @(posedge clk_i) begin
    if (advance_i && window_done_q) begin
      grad_q <= grad_sum_q;
      error_power_q <= power_sum_q[PowerError];
      omega_q <= omega_last_q;
      dtheta_q <= AngleWidth'(theta_sum_q >>> window_q.window_log);
      rho_q <= window_q.settings.rho;
      input_mean_q <= InputMeanWidth'(power_sum_q[PowerInput] >> window_q.window_log);
      power_x_mean_q <= MeanWidth'(power_sum_q[PowerX] >> window_q.window_log);
      power_y_mean_q <= MeanWidth'(power_sum_q[PowerY] >> window_q.window_log);
      corr_mean_q[LagZero].re <= CorrMeanWidth'(corr_sum_q[LagZero].re >>> window_q.window_log);
      corr_mean_q[LagZero].im <= CorrMeanWidth'(corr_sum_q[LagZero].im >>> window_q.window_log);
      // Lags + and - have one term per pair and count twice
      for (int lag = LagPlus; lag < Lags; lag++) begin
        corr_mean_q[lag].re <= CorrMeanWidth'(corr_sum_q[lag].re >>> (window_q.window_log - 1));
        corr_mean_q[lag].im <= CorrMeanWidth'(corr_sum_q[lag].im >>> (window_q.window_log - 1));
      end
    end
  end

  // Stage 5, square parts and thresholds
  // Stages 5 to 7 load on all advances without a valid, because their inputs hold still from the end of one
  // window to the end of the next.
  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      for (int lag = 0; lag < Lags; lag++) begin
        corr_parts_q[lag].re <= square_parts(corr_mean_q[lag].re);
        corr_parts_q[lag].im <= square_parts(corr_mean_q[lag].im);
      end
      for (int half = 0; half < 2; half++) begin
        rho_power_q[half] <= rho_power_t'(rho_q) * rho_power_t'(power_half(power_x_mean_q, half));
      end
      los_q <= limit_t'(input_mean_q) < limit_t'(window_result_q.settings.los_threshold);
      low_q <= (window_result_q.settings.mode inside {ModeCma, ModeAuto}) &&
          ((limit_t'(power_x_mean_q) < limit_t'(window_result_q.settings.floor_threshold)) ||
           (limit_t'(power_y_mean_q) < limit_t'(window_result_q.settings.floor_threshold)));
    end
  end

  // Stage 6, square sums in halves and the products of the limit
  always_comb begin
    for (int lag = 0; lag < Lags; lag++) begin
      square_terms_t terms;
      terms = square_terms(corr_parts_q[lag]);
      corr_low[lag] = '0;
      corr_high[lag] = '0;
      for (int term = 0; term < SquareTerms; term++) begin
        corr_low[lag] += square_low_t'(terms[term][SquareSplit-1:0]);
        corr_high[lag] += square_high_t'(terms[term] >> SquareSplit);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      corr_low_q  <= corr_low;
      corr_high_q <= corr_high;
      for (int x_half = 0; x_half < 2; x_half++) begin
        for (int y_half = 0; y_half < 2; y_half++) begin
          limit_parts_q[x_half][y_half] <= limit_part_t'(rho_power_q[x_half]) *
              limit_part_t'(power_half(power_y_mean_q, y_half));
        end
      end
    end
  end

  // Stage 7, squares with the carry of their low half, and the limit in halves
  always_comb begin
    limit_low  = '0;
    limit_high = '0;
    for (int x_half = 0; x_half < 2; x_half++) begin
      for (int y_half = 0; y_half < 2; y_half++) begin
        compare_t term;
        term = compare_t'(limit_parts_q[x_half][y_half]) << (PowerSplit * (x_half + y_half));
        limit_low += limit_low_t'(term[LimitSplit-1:0]);
        limit_high += limit_high_t'(term >> LimitSplit);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      for (int lag = 0; lag < Lags; lag++) begin
        corr_square_q[lag] <= {
          corr_high_q[lag] + square_high_t'(corr_low_q[lag] >> SquareSplit),
          corr_low_q[lag][SquareSplit-1:0]
        };
      end
      limit_low_q  <= limit_low;
      limit_high_q <= limit_high;
    end
  end

  // Stage 8, decisions
  logic [LimitCarryWidth-1:0] limit_carry;
  compare_t norm;
  limit_diff_t norm_excess;
  logic over_limit;
  logic degenerate;
  logic frozen;
  logic reload;
  logic reinit;

  always_comb begin
    // The limit is (high + carry) 2^LimitSplit + low, with the carry of the low half below 4
    limit_carry = LimitCarryWidth'(limit_low_q >> LimitSplit);
    over_limit  = 1'b0;
    for (int lag = 0; lag < Lags; lag++) begin
      norm = compare_t'(corr_square_q[lag]) << NormShift;
      norm_excess = limit_diff_t'(norm >> LimitSplit) - limit_diff_t'(limit_high_q);
      over_limit |= (norm_excess > limit_diff_t'(limit_carry)) ||
          (norm_excess == limit_diff_t'(limit_carry) && norm[LimitSplit-1:0] > limit_low_q[LimitSplit-1:0]);
    end
    degenerate = over_limit && !window_result_q.dd && window_result_q.settings.rho != '0 && !reinit_last_q;
    frozen = window_result_q.settings.freeze;
    reload = !frozen && !los_q && low_q;
    reinit = !frozen && !los_q && !low_q && degenerate;
  end

  // Stage control and the copy of the finished window's settings
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scaled_q        <= 1'b0;
      split_q         <= 1'b0;
      squared_q       <= 1'b0;
      weighed_q       <= 1'b0;
      window_result_q <= '0;
    end else if (advance_i) begin
      scaled_q  <= window_done_q;
      split_q   <= scaled_q;
      squared_q <= split_q;
      weighed_q <= squared_q;
      if (window_done_q) begin
        window_result_q <= window_q;
      end
    end
  end

  // Input power for the step. The 48-lane mean reaches 2^20 only when every subset sample of the window is
  // -128 - 128j, and we hold that one value at 2^20 - 1 so that it does not wrap to the smallest power.
  function automatic logic [InputPowerWidth-1:0] input_power_of(input_mean_t mean);
    logic [InputCapWidth-1:0] wide;
    wide = InputCapWidth'(mean);
    if (wide[InputCapWidth-1:InputPowerWidth] != '0) return '1;
    return wide[InputPowerWidth-1:0];
  endfunction

  // The next window skips the degeneracy test after a reinitialization, and after a row move, which the tap
  // bank reports some cycles after the result. A move pulse in the cycle of a result still sets the flag.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= 1'b0;
      result_q       <= '0;
      reinit_last_q  <= 1'b0;
    end else begin
      result_valid_q <= advance_i && weighed_q;
      if (advance_i && weighed_q) begin
        result_q.window <= window_result_q;
        result_q.los <= los_q;
        result_q.reload <= reload;
        result_q.reinit <= reinit;
        result_q.dtheta <= dtheta_q;
        result_q.error_power <= error_power_q;
        result_q.input_power <= input_power_of(input_mean_q);
        result_q.omega <= omega_q;
        reinit_last_q <= reinit || moved_i;
      end else if (moved_i) begin
        reinit_last_q <= 1'b1;
      end
    end
  end

  assign result_valid_o = result_valid_q;
  assign result_o = result_q;
  assign grad_o = grad_q;

  // Assertions
`ifndef SYNTHESIS
  info_t samples_info_q[Delay];
  logic  window_open_q;
  logic  result_due_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int stage = 0; stage < int'(Delay); stage++) begin
        samples_info_q[stage] <= '0;
      end
    end else if (advance_i) begin
      samples_info_q[0] <= samples_info_i;
      for (int stage = 1; stage < int'(Delay); stage++) begin
        samples_info_q[stage] <= samples_info_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_open_q <= 1'b0;
      result_due_q  <= 1'b0;
    end else begin
      if (advance_i && subset_tag_q.info.valid) begin
        window_open_q <= !subset_tag_q.info.last;
      end
      if (advance_i && window_done_q) begin
        result_due_q <= 1'b1;
      end else if (result_valid_q) begin
        result_due_q <= 1'b0;
      end
    end
  end

  a_samples_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   info_i.valid |-> info_i == samples_info_q[Delay-1]);
  a_window_starts_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   subset_tag_q.info.valid && !window_open_q |-> subset_tag_q.info.first);
  a_window_no_early_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   subset_tag_q.info.valid && window_open_q |-> !subset_tag_q.info.first);
  a_result_one_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_valid_o |=> !result_valid_o);
  a_one_result_per_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_valid_o |-> result_due_q);
  a_results_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   advance_i && window_done_q |-> !result_due_q || result_valid_q);
  a_window_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   window_done_q |-> int'(window_q.window_log) inside {[WindowLogMin : WindowLogMax]});
  a_means_fit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   advance_i && window_done_q |->
                   (power_sum_q[PowerX] >> window_q.window_log) < (1 << MeanWidth) &&
                   (power_sum_q[PowerY] >> window_q.window_log) < (1 << MeanWidth) &&
                   (power_sum_q[PowerInput] >> window_q.window_log) < (1 << InputMeanWidth));

  // The squares and the limit taken in parts agree with the whole products
  compare_t limit_whole;
  logic over_limit_whole;

  always_comb begin
    limit_whole = compare_t'(power_x_mean_q) * compare_t'(power_y_mean_q) *
        compare_t'(window_result_q.settings.rho);
    over_limit_whole = 1'b0;
    for (int lag = 0; lag < Lags; lag++) begin
      over_limit_whole |= (compare_t'(corr_square_q[lag]) << NormShift) > limit_whole;
    end
  end

  for (genvar lag = 0; lag < Lags; lag++) begin : g_square_checks
    a_square_parts :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     weighed_q |-> corr_square_q[lag] ==
                     square_t'(corr_mean_q[lag].re * corr_mean_q[lag].re) +
                     square_t'(corr_mean_q[lag].im * corr_mean_q[lag].im));
  end

  a_limit_parts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   weighed_q |-> over_limit == over_limit_whole && rho_q == window_result_q.settings.rho);
  // A move follows a window whose update stepped with centring on, and reaches us before the next decision
  a_moved_one_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) moved_i |=> !moved_i);
  a_moved_after_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   moved_i |-> result_q.window.settings.centre && !result_q.window.settings.freeze &&
                   !result_q.los && !result_q.reload && !result_q.reinit);
  a_moved_before_next_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni) moved_i |-> !(advance_i && weighed_q));
  a_dtheta_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   advance_i && window_done_q |->
                   (theta_sum_q >>> window_q.window_log) >= -(1 << (AngleWidth - 1)) &&
                   (theta_sum_q >>> window_q.window_log) < (1 << (AngleWidth - 1)));
`endif

endmodule
