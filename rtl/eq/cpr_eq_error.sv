// The error unit rounds the subset outputs to the symbols p, hands them to the carrier tracker and rotates
// each by its carrier phase once the tracker is done. The CMA or DD error of the window, the output symbols,
// δ and ω leave LatencyError advances after the beat came in.
module cpr_eq_error
  import cpr_eq_pkg::*;
#(
    parameter cpr_eq_cfg_t CFG = CPR_EQ_CFG_DEFAULT
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             advance_i,
    input  window_settings_t                                 window_i,
    input  info_t                                            info_i,
    input  cplx_full_t       [2*subset_pairs(CFG.lanes)-1:0] x_i,
    input  cplx_full_t       [2*subset_pairs(CFG.lanes)-1:0] y_i,
    output info_t                                            info_o,
    output cplx_error_t      [2*subset_pairs(CFG.lanes)-1:0] error_x_o,
    output cplx_error_t      [2*subset_pairs(CFG.lanes)-1:0] error_y_o,
    output cplx8_t           [2*subset_pairs(CFG.lanes)-1:0] out_x_o,
    output cplx8_t           [2*subset_pairs(CFG.lanes)-1:0] out_y_o,
    output angle_t                                           theta_diff_o,
    output angle_t                                           omega_o
);

  localparam int unsigned Lanes = CFG.lanes;
  localparam int unsigned Symbols = 2 * subset_pairs(Lanes);
  localparam int unsigned Polarizations = 2;
  localparam int unsigned PolX = 0;
  localparam int unsigned PolY = 1;

  // Stages, numbered by the advance that loads them
  localparam int unsigned StageSymbol = 1;
  localparam int unsigned StageFreqSum = 5;
  localparam int unsigned StageSmooth = 6;
  localparam int unsigned StageOmegaCordic = 13;
  localparam int unsigned StageLaneTrig = 15;
  localparam int unsigned StagePhaseSum = 19;
  localparam int unsigned StageThetaCordic = 26;
  localparam int unsigned StageCarrier = 27;
  localparam int unsigned StageCarrierTrig = StageCarrier + 1;
  localparam int unsigned StageRotate = StageCarrierTrig + 1;
  localparam int unsigned StageDecide = StageRotate + 1;
  localparam int unsigned StageTurn = StageDecide + 1;
  localparam int unsigned StageOutput = StageTurn + 1;

  // Widths
  localparam int unsigned WideWidth = 40;
  localparam int unsigned SymbolWidth = cpr_pkg::SymbolWidth;
  localparam int unsigned TrigIndexWidth = cpr_pkg::TrigIndexWidth;
  localparam int unsigned TrigWidth = cpr_pkg::TrigWidth;
  localparam int unsigned RotateShift = TrigWidth - 1;
  localparam int unsigned RotationWidth = SymbolWidth + TrigWidth + 2;
  localparam int unsigned SliceWidth = RotationWidth - RotateShift;
  localparam int unsigned DecisionWidth = 13;
  localparam int unsigned TurnProductWidth = DecisionWidth + TrigWidth + 1;
  localparam int unsigned TurnWidth = TurnProductWidth - RotateShift;
  localparam int unsigned DdWidth = TurnWidth + 1;
  localparam int unsigned ModulusWidth = 2 * SymbolWidth + 2;
  localparam int unsigned ModulusLowWidth = ModulusWidth / 2;
  localparam int unsigned ModulusHighWidth = ModulusWidth - ModulusLowWidth;
  localparam int unsigned PartialWidth = SymbolWidth + ModulusLowWidth + 1;
  localparam int unsigned CmaWidth = 32;
  localparam int unsigned CmaShiftWidth = 5;
  localparam int unsigned OutputShift = TapFrac - SubsetShift;
  localparam int unsigned OutputSumWidth = SymbolWidth + 1;

  typedef logic signed [WideWidth-1:0] wide_t;
  typedef cpr_pkg::symbol_t symbol_t;
  typedef cpr_pkg::cplx_symbol_t cplx_symbol_t;
  typedef cpr_pkg::sample_t sample_t;
  typedef cplx_symbol_t [Polarizations-1:0][Symbols-1:0] symbol_beat_t;
  typedef logic [Polarizations-1:0][Symbols-1:0][1:0] round_beat_t;

  typedef logic [TrigIndexWidth-1:0] trig_index_t;
  typedef logic signed [TrigWidth-1:0] trig_value_t;
  typedef struct packed {
    trig_value_t c;
    trig_value_t s;
  } trig_t;
  typedef trig_t [Polarizations-1:0][Symbols-1:0] trig_beat_t;
  typedef logic signed [RotationWidth-1:0] rotation_t;
  typedef logic signed [SliceWidth-1:0] slice_t;
  typedef struct packed {
    slice_t re;
    slice_t im;
  } cplx_slice_t;
  typedef logic signed [DecisionWidth-1:0] decision_t;
  typedef struct packed {
    decision_t re;
    decision_t im;
  } cplx_decision_t;
  typedef logic signed [TurnProductWidth-1:0] turn_product_t;
  typedef logic signed [TurnWidth-1:0] turn_t;
  typedef struct packed {
    turn_t re;
    turn_t im;
  } cplx_turn_t;
  typedef logic signed [DdWidth-1:0] dd_t;
  typedef logic signed [ModulusWidth-1:0] modulus_t;
  typedef logic signed [ModulusHighWidth-1:0] modulus_high_t;
  typedef logic signed [PartialWidth-1:0] partial_t;
  typedef struct packed {
    partial_t re;
    partial_t im;
  } cplx_partial_t;
  typedef struct packed {
    cplx_partial_t high;
    cplx_partial_t low;
  } cma_partial_t;
  typedef logic signed [CmaWidth-1:0] cma_t;
  typedef struct packed {
    cma_t re;
    cma_t im;
  } cplx_cma_t;
  typedef logic [CmaShiftWidth-1:0] cma_shift_t;
  typedef logic signed [OutputSumWidth-1:0] output_sum_t;

  // Settings that the tracker and the error read
  typedef struct packed {
    logic mod_16qam;
    logic dd;
    logic [15:0] r2_qpsk;
    logic [15:0] r2_16qam;
    logic [7:0] level_qpsk;
    logic [7:0] level_16qam;
    cma_shift_t cma_shift;
    logic [3:0] freq_smooth;
    logic [SumWidth-1:0] track_threshold;
    logic [15:0] ring_inner;
    logic [15:0] ring_outer;
  } track_settings_t;

  typedef struct packed {
    info_t info;
    logic  bank;
  } tag_t;

  localparam wide_t SymbolRound = wide_t'(1) <<< (SubsetShift - 1);
  localparam rotation_t RotateRound = rotation_t'(1) <<< (RotateShift - 1);
  localparam turn_product_t TurnRound = turn_product_t'(1) <<< (RotateShift - 1);
  localparam output_sum_t OutputRound = output_sum_t'(1) <<< (OutputShift - 1);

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

  // p = sat(rnd(Y, 8), 10)
  function automatic symbol_t round_symbol(full_t value);
    wide_t rounded;
    rounded = (wide_t'(value) + SymbolRound) >>> SubsetShift;
    return symbol_t'(saturate(rounded, SymbolWidth));
  endfunction

  // z = rot(p, φ), not saturated
  function automatic cplx_slice_t rotate(cplx_symbol_t value, trig_t trig);
    rotation_t   re;
    rotation_t   im;
    cplx_slice_t rotated;
    re = rotation_t'(value.re) * rotation_t'(trig.c) + rotation_t'(value.im) * rotation_t'(trig.s) +
        RotateRound;
    im = rotation_t'(value.im) * rotation_t'(trig.c) - rotation_t'(value.re) * rotation_t'(trig.s) +
        RotateRound;
    re = re >>> RotateShift;
    im = im >>> RotateShift;
    rotated.re = slice_t'(re);
    rotated.im = slice_t'(im);
    return rotated;
  endfunction

  // One axis of the slicer, where 0 counts as positive
  function automatic decision_t decide(slice_t axis, logic mod_16qam, logic [7:0] level_qpsk,
                                       logic [7:0] level_16qam);
    decision_t level;
    decision_t twice;
    decision_t value;
    logic outer;
    value = decision_t'(axis);
    if (mod_16qam) begin
      level = decision_t'({level_16qam, 2'b00});
      twice = level <<< 1;
      outer = axis[SliceWidth-1] ? value <= -twice : value >= twice;
      if (outer) begin
        level = level + twice;
      end
    end else begin
      level = decision_t'({level_qpsk, 2'b00});
    end
    return axis[SliceWidth-1] ? -level : level;
  endfunction

  // t = d turned forward by φ
  function automatic cplx_turn_t turn_decision(cplx_decision_t decision, trig_t trig);
    turn_product_t re;
    turn_product_t im;
    cplx_turn_t turned;
    re = turn_product_t'(decision.re) * turn_product_t'(trig.c) -
        turn_product_t'(decision.im) * turn_product_t'(trig.s) + TurnRound;
    im = turn_product_t'(decision.re) * turn_product_t'(trig.s) +
        turn_product_t'(decision.im) * turn_product_t'(trig.c) + TurnRound;
    re = re >>> RotateShift;
    im = im >>> RotateShift;
    turned.re = turn_t'(re);
    turned.im = turn_t'(im);
    return turned;
  endfunction

  // sat(p - t, 8)
  function automatic cplx_error_t dd_error(cplx_symbol_t symbol, cplx_turn_t turned);
    dd_t re;
    dd_t im;
    cplx_error_t error;
    re = dd_t'(symbol.re) - dd_t'(turned.re);
    im = dd_t'(symbol.im) - dd_t'(turned.im);
    error.re = error_t'(saturate(wide_t'(re), ErrorWidth));
    error.im = error_t'(saturate(wide_t'(im), ErrorWidth));
    return error;
  endfunction

  // p (|p|^2 - 16 R2) as the products of p with the high and the low half of the modulus
  function automatic cma_partial_t cma_partial(cplx_symbol_t symbol, modulus_t modulus);
    modulus_high_t high;
    partial_t low;
    cma_partial_t partial;
    high = modulus_high_t'(modulus >>> ModulusLowWidth);
    low = partial_t'({1'b0, modulus[ModulusLowWidth-1:0]});
    partial.high.re = partial_t'(symbol.re) * partial_t'(high);
    partial.high.im = partial_t'(symbol.im) * partial_t'(high);
    partial.low.re = partial_t'(symbol.re) * low;
    partial.low.im = partial_t'(symbol.im) * low;
    return partial;
  endfunction

  // Rounding half of rnd(e, CMA_SHIFT)
  function automatic cma_t cma_half(cma_shift_t shift);
    return (shift == '0) ? '0 : cma_t'(1) <<< (shift - cma_shift_t'(1));
  endfunction

  // e plus the rounding half
  function automatic cplx_cma_t cma_sum(cma_partial_t partial, cma_t half);
    cplx_cma_t sum;
    sum.re = (cma_t'(partial.high.re) <<< ModulusLowWidth) + cma_t'(partial.low.re) + half;
    sum.im = (cma_t'(partial.high.im) <<< ModulusLowWidth) + cma_t'(partial.low.im) + half;
    return sum;
  endfunction

  // sat(rnd(e, CMA_SHIFT), 8), with the rounding half already added
  function automatic cplx_error_t cma_error(cplx_cma_t rounded, cma_shift_t shift);
    cma_t re;
    cma_t im;
    cplx_error_t error;
    re = rounded.re >>> shift;
    im = rounded.im >>> shift;
    error.re = error_t'(saturate(wide_t'(re), ErrorWidth));
    error.im = error_t'(saturate(wide_t'(im), ErrorWidth));
    return error;
  endfunction

  // o = sat(rnd(Y, 10), 8) from p and the bit h below its rounding point. This holds because rnd(Y, 10)
  // equals floor((p - h + 2) / 4), and a saturated p gives the same saturated o.
  function automatic cplx8_t output_symbol(cplx_symbol_t symbol, logic [1:0] round);
    output_sum_t re;
    output_sum_t im;
    cplx8_t out;
    re = (output_sum_t'(symbol.re) - output_sum_t'(round[1]) + OutputRound) >>> OutputShift;
    im = (output_sum_t'(symbol.im) - output_sum_t'(round[0]) + OutputRound) >>> OutputShift;
    out.re = sample_t'(saturate(wide_t'(re), SampleWidth));
    out.im = sample_t'(saturate(wide_t'(im), SampleWidth));
    return out;
  endfunction

  logic unused_window;
  logic beat_first;
  logic bank_q;
  track_settings_t [1:0] bank_settings_q;
  track_settings_t window_settings;
  tag_t tag;
  tag_t [LatencyError:1] tag_q;

  symbol_beat_t rounded_symbol;
  round_beat_t round_bit;
  symbol_beat_t symbol_q;
  round_beat_t round_q;
  round_beat_t round_output;
  symbol_beat_t symbol_tracked;
  symbol_beat_t symbol_rotate;
  symbol_beat_t symbol_cma;
  symbol_beat_t symbol_output;

  trig_index_t [Polarizations-1:0][Symbols-1:0] carrier_index;
  angle_t theta_diff;
  angle_t omega;
  angle_t theta_diff_output;
  angle_t omega_output;

  trig_beat_t carrier_trig;
  trig_beat_t carrier_trig_q;
  trig_beat_t carrier_trig_turn;
  cplx_slice_t [Polarizations-1:0][Symbols-1:0] rotated_q;
  modulus_t [Polarizations-1:0][Symbols-1:0] modulus_q;
  cplx_decision_t [Polarizations-1:0][Symbols-1:0] decision_q;
  cma_partial_t [Polarizations-1:0][Symbols-1:0] cma_partial_q;
  cma_t cma_half_q;
  cplx_turn_t [Polarizations-1:0][Symbols-1:0] turned_q;
  cplx_cma_t [Polarizations-1:0][Symbols-1:0] cma_round_q;

  cplx_error_t [Polarizations-1:0][Symbols-1:0] error_next;
  cplx8_t [Polarizations-1:0][Symbols-1:0] out_next;
  cplx_error_t [Polarizations-1:0][Symbols-1:0] error_q;
  cplx8_t [Polarizations-1:0][Symbols-1:0] out_q;
  angle_t theta_diff_q;
  angle_t omega_q;

  // Window settings, loaded when a window's first beat enters
  // Each beat carries the bank of settings it was loaded with, because the last beats of a window are still
  // in flight when the first beat of the next window loads the other bank. A window is longer than the
  // pipeline, which leaves no beat in flight on the bank we load.
  assign unused_window = ^{window_i.settings.mode, window_i.settings.freeze, window_i.settings.xy_align,
                           window_i.settings.mu_cma, window_i.settings.mu_dd, window_i.settings.lambda,
                           window_i.settings.xy_shift, window_i.settings.glog,
                           window_i.settings.auto_windows, window_i.settings.los_threshold,
                           window_i.settings.floor_threshold, window_i.settings.rho,
                           window_i.window_log};

  assign beat_first = info_i.valid && info_i.first;

  always_comb begin
    window_settings.mod_16qam = window_i.settings.mod_16qam;
    window_settings.dd = window_i.dd;
    window_settings.r2_qpsk = window_i.settings.r2_qpsk;
    window_settings.r2_16qam = window_i.settings.r2_16qam;
    window_settings.level_qpsk = window_i.settings.level_qpsk;
    window_settings.level_16qam = window_i.settings.level_16qam;
    window_settings.cma_shift = window_i.settings.cma_shift;
    window_settings.freq_smooth = window_i.settings.freq_smooth;
    window_settings.track_threshold = window_i.settings.track_threshold;
    window_settings.ring_inner = window_i.settings.ring_inner;
    window_settings.ring_outer = window_i.settings.ring_outer;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_q <= '0;
      bank_settings_q <= '0;
    end else if (advance_i && beat_first) begin
      bank_q <= !bank_q;
      bank_settings_q[!bank_q] <= window_settings;
    end
  end

  // Sideband and bank per stage
  assign tag.info = info_i;
  assign tag.bank = beat_first ? !bank_q : bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q <= '0;
    end else if (advance_i) begin
      tag_q <= {tag_q[LatencyError-1:1], tag};
    end
  end

  assign info_o = tag_q[LatencyError].info;

  // Subset symbols
  always_comb begin
    for (int symbol_index = 0; symbol_index < Symbols; symbol_index++) begin
      rounded_symbol[PolX][symbol_index].re = round_symbol(x_i[symbol_index].re);
      rounded_symbol[PolX][symbol_index].im = round_symbol(x_i[symbol_index].im);
      rounded_symbol[PolY][symbol_index].re = round_symbol(y_i[symbol_index].re);
      rounded_symbol[PolY][symbol_index].im = round_symbol(y_i[symbol_index].im);
      round_bit[PolX][symbol_index] = {
        x_i[symbol_index].re[SubsetShift-1], x_i[symbol_index].im[SubsetShift-1]
      };
      round_bit[PolY][symbol_index] = {
        y_i[symbol_index].re[SubsetShift-1], y_i[symbol_index].im[SubsetShift-1]
      };
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      symbol_q <= rounded_symbol;
      round_q  <= round_bit;
    end
  end

  // Carrier tracker
  cpr_eq_tracker #(
      .CFG(CFG)
  ) u_tracker (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .advance_i(advance_i),
      .ring_16qam_i(bank_settings_q[tag_q[StageSymbol].bank].mod_16qam),
      .ring_inner_i(bank_settings_q[tag_q[StageSymbol].bank].ring_inner),
      .ring_outer_i(bank_settings_q[tag_q[StageSymbol].bank].ring_outer),
      .smooth_valid_i(tag_q[StageFreqSum].info.valid),
      .smooth_shift_i(bank_settings_q[tag_q[StageFreqSum-1].bank].freq_smooth),
      .omega_threshold_i(bank_settings_q[tag_q[StageSmooth].bank].track_threshold),
      .omega_valid_i(tag_q[StageOmegaCordic].info.valid),
      .theta_threshold_i(bank_settings_q[tag_q[StagePhaseSum].bank].track_threshold),
      .theta_valid_i(tag_q[StageThetaCordic].info.valid),
      .symbol_i(symbol_q),
      .symbol_o(symbol_tracked),
      .carrier_index_o(carrier_index),
      .theta_diff_o(theta_diff),
      .omega_o(omega)
  );

  cpr_pipe #(
      .Depth (StageCarrierTrig - StageLaneTrig),
      .data_t(symbol_beat_t)
  ) u_symbol_rotate_pipe (
      .clk_i(clk_i),
      .advance_i(advance_i),
      .data_i(symbol_tracked),
      .data_o(symbol_rotate)
  );

  // Carrier rotation and CMA modulus
  for (genvar pol = 0; pol < Polarizations; pol++) begin : g_carrier_pol
    for (genvar symbol_index = 0; symbol_index < Symbols; symbol_index++) begin : g_carrier_trig
      cpr_sincos u_sincos (
          .index_i(carrier_index[pol][symbol_index]),
          .cos_o  (carrier_trig[pol][symbol_index].c),
          .sin_o  (carrier_trig[pol][symbol_index].s)
      );
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      carrier_trig_q <= carrier_trig;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      for (int pol = 0; pol < Polarizations; pol++) begin
        for (int symbol_index = 0; symbol_index < Symbols; symbol_index++) begin
          cplx_symbol_t value;
          logic [15:0] radius;
          value = symbol_rotate[pol][symbol_index];
          radius = bank_settings_q[tag_q[StageCarrierTrig].bank].mod_16qam ?
              bank_settings_q[tag_q[StageCarrierTrig].bank].r2_16qam :
              bank_settings_q[tag_q[StageCarrierTrig].bank].r2_qpsk;
          rotated_q[pol][symbol_index] <= rotate(value, carrier_trig_q[pol][symbol_index]);
          modulus_q[pol][symbol_index] <= modulus_t'(value.re) * modulus_t'(value.re) +
              modulus_t'(value.im) * modulus_t'(value.im) - modulus_t'({radius, 4'b0000});
        end
      end
    end
  end

  // Decision and the two halves of the CMA product
  // We split the modulus into its high and low halves and add the two partial products in the next stage
  // with the rounding half, because the whole product does not fit one cycle.
  cpr_pipe #(
      .Depth (StageRotate - StageCarrierTrig),
      .data_t(symbol_beat_t)
  ) u_symbol_cma_pipe (
      .clk_i(clk_i),
      .advance_i(advance_i),
      .data_i(symbol_rotate),
      .data_o(symbol_cma)
  );

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      for (int pol = 0; pol < Polarizations; pol++) begin
        for (int symbol_index = 0; symbol_index < Symbols; symbol_index++) begin
          decision_q[pol][symbol_index].re <= decide(
              rotated_q[pol][symbol_index].re,
              bank_settings_q[tag_q[StageRotate].bank].mod_16qam,
              bank_settings_q[tag_q[StageRotate].bank].level_qpsk,
              bank_settings_q[tag_q[StageRotate].bank].level_16qam
          );
          decision_q[pol][symbol_index].im <= decide(
              rotated_q[pol][symbol_index].im,
              bank_settings_q[tag_q[StageRotate].bank].mod_16qam,
              bank_settings_q[tag_q[StageRotate].bank].level_qpsk,
              bank_settings_q[tag_q[StageRotate].bank].level_16qam
          );
          cma_partial_q[pol][symbol_index] <= cma_partial(
              symbol_cma[pol][symbol_index], modulus_q[pol][symbol_index]
          );
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      cma_half_q <= cma_half(bank_settings_q[tag_q[StageRotate].bank].cma_shift);
    end
  end

  // Decision turned forward and CMA rounding
  cpr_pipe #(
      .Depth (StageDecide - StageCarrierTrig),
      .data_t(trig_beat_t)
  ) u_trig_pipe (
      .clk_i(clk_i),
      .advance_i(advance_i),
      .data_i(carrier_trig_q),
      .data_o(carrier_trig_turn)
  );

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      for (int pol = 0; pol < Polarizations; pol++) begin
        for (int symbol_index = 0; symbol_index < Symbols; symbol_index++) begin
          turned_q[pol][symbol_index] <= turn_decision(
              decision_q[pol][symbol_index], carrier_trig_turn[pol][symbol_index]
          );
          cma_round_q[pol][symbol_index] <= cma_sum(cma_partial_q[pol][symbol_index], cma_half_q);
        end
      end
    end
  end

  // Errors and output symbols
  cpr_pipe #(
      .Depth (StageTurn - StageRotate),
      .data_t(symbol_beat_t)
  ) u_symbol_output_pipe (
      .clk_i(clk_i),
      .advance_i(advance_i),
      .data_i(symbol_cma),
      .data_o(symbol_output)
  );

  cpr_pipe #(
      .Depth (StageTurn - StageSymbol),
      .data_t(round_beat_t)
  ) u_round_pipe (
      .clk_i(clk_i),
      .advance_i(advance_i),
      .data_i(round_q),
      .data_o(round_output)
  );

  cpr_pipe #(
      .Depth (StageTurn - StageCarrier),
      .data_t(logic [2*AngleWidth-1:0])
  ) u_angle_pipe (
      .clk_i(clk_i),
      .advance_i(advance_i),
      .data_i({theta_diff, omega}),
      .data_o({theta_diff_output, omega_output})
  );

  always_comb begin
    for (int pol = 0; pol < Polarizations; pol++) begin
      for (int symbol_index = 0; symbol_index < Symbols; symbol_index++) begin
        if (bank_settings_q[tag_q[StageTurn].bank].dd) begin
          error_next[pol][symbol_index] =
              dd_error(symbol_output[pol][symbol_index], turned_q[pol][symbol_index]);
        end else begin
          error_next[pol][symbol_index] = cma_error(
              cma_round_q[pol][symbol_index], bank_settings_q[tag_q[StageTurn].bank].cma_shift);
        end
        out_next[pol][symbol_index] =
            output_symbol(symbol_output[pol][symbol_index], round_output[pol][symbol_index]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      error_q <= error_next;
      out_q <= out_next;
      theta_diff_q <= theta_diff_output;
      omega_q <= omega_output;
    end
  end

  assign error_x_o = error_q[PolX];
  assign error_y_o = error_q[PolY];
  assign out_x_o = out_q[PolX];
  assign out_y_o = out_q[PolY];
  assign theta_diff_o = theta_diff_q;
  assign omega_o = omega_q;

  // Assertions
`ifndef SYNTHESIS
  logic [LatencyError-1:1] bank_busy;

  always_comb begin
    for (int stage = 1; stage < LatencyError; stage++) begin
      bank_busy[stage] = tag_q[stage].info.valid && tag_q[stage].bank == !bank_q;
    end
  end

  a_latency_matches :
  assert property (@(posedge clk_i) StageOutput == LatencyError);
  a_symbol_width :
  assert property (@(posedge clk_i) SymbolWidth == SubsetWidth);
  a_bank_free_on_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      advance_i && beat_first |-> bank_busy == '0);
  a_info_holds_on_stall :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !advance_i |=> $stable(info_o));
  a_settings_hold_inside_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(advance_i && beat_first) |=> $stable(
      bank_settings_q
  ) && $stable(
      bank_q
  ));
`endif

endmodule
