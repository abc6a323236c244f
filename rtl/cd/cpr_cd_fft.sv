// Fully parallel N-point transform, forward or inverse
//
// We run radix-4 decimation in frequency on all N points at once and finish with one radix-2 layer. Each
// radix-4 step registers its two butterfly layers in one stage and its twiddle layer in the next, and the
// last twiddle layer shares its stage with the radix-2 layer. The twiddles are constants, and synthesis
// builds each product from shifted adds. The outputs are wired to their bins in natural order, and the
// radix-2 layer is built only for the kept bins.
module cpr_cd_fft #(
    parameter int unsigned Points = 128,
    parameter int unsigned Kept = Points,
    parameter bit Inverse = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic advance_i,
    input cpr_cd_pkg::info_t info_i,
    input logic [Points-1:0][2*cpr_cd_pkg::fft_width(Points, Inverse, 0)-1:0] data_i,
    output cpr_cd_pkg::info_t info_o,
    output logic [Kept-1:0][2*cpr_cd_pkg::fft_out_width(Points, Inverse)-1:0] data_o
);

  import cpr_cd_pkg::*;

  localparam int unsigned Steps = fft_steps(Points);
  localparam int unsigned Stages = fft_latency(Points);
  localparam int unsigned InWidth = fft_width(Points, Inverse, 0);
  localparam int unsigned OutWidth = fft_out_width(Points, Inverse);
  localparam int unsigned FirstKept = Points - Kept;
  localparam int signed Sigma = Inverse ? 1 : -1;

  // Holds any exact value, including a twiddle product before its rounding
  localparam int unsigned ExactWidth = widest_layer() + TwiddleFrac + 4;

  typedef logic signed [ExactWidth-1:0] exact_t;

  typedef struct packed {
    exact_t re;
    exact_t im;
  } exact_cplx_t;

  // Schedule
  function automatic int unsigned widest_layer();
    int unsigned widest = 0;
    for (int unsigned layer = 0; layer < 2 * StepsMax + 2; layer++) begin
      if (fft_width(Points, Inverse, layer) > widest) widest = fft_width(Points, Inverse, layer);
    end
    return widest;
  endfunction

  // Index maps
  // At step s the sub-sequences have length L = N / 4^s. Position p of a layer holds element p mod L of
  // sub-sequence p / L, and after the twiddle layer branch q of element n sits at q L/4 + n.
  function automatic int unsigned step_length(int unsigned step);
    return Points >> (2 * step);
  endfunction

  function automatic int unsigned twiddle_exponent(int unsigned step, int unsigned position);
    int unsigned length = step_length(step);
    int unsigned quarter = length / 4;
    return ((position % length) / quarter) * (position % quarter);
  endfunction

  // Bin k = q1 + 4 q2 + ... + 4^S c sits at position ((q1 4 + q2) 4 + ...) 2 + c
  function automatic int unsigned bin_position(int unsigned bin);
    int unsigned rest = bin;
    int unsigned position = 0;
    for (int unsigned step = 0; step < Steps; step++) begin
      position = position * 4 + rest % 4;
      rest = rest / 4;
    end
    return position * 2 + rest;
  endfunction

  // Twiddle part round(2^TwiddleFrac cos(2 pi e / L)) or the same with sin, which is never a tie
  function automatic int twiddle_part(int unsigned length, int unsigned exponent, bit sine);
    real angle;
    real value;
    angle = 2.0 * 3.14159265358979323846 * real'(exponent) / real'(length);
    value = real'(1 << TwiddleFrac) * (sine ? $sin(angle) : $cos(angle));
    return int'($floor(value + 0.5));
  endfunction

  // Nonzero digits of the canonical signed-digit form
  function automatic int unsigned signed_digits(int value);
    int unsigned digits = 0;
    int rest = value < 0 ? -value : value;
    while (rest != 0) begin
      if (rest % 2 != 0) begin
        digits++;
        rest = (rest % 4 == 3) ? rest + 1 : rest - 1;
      end
      rest = rest / 2;
    end
    return digits;
  endfunction

  function automatic int sign_of(int value);
    return (value > 0) ? 1 : (value < 0) ? -1 : 0;
  endfunction

  // Complex helpers
  function automatic exact_cplx_t add(exact_cplx_t a, exact_cplx_t b);
    return '{re: a.re + b.re, im: a.im + b.im};
  endfunction

  function automatic exact_cplx_t sub(exact_cplx_t a, exact_cplx_t b);
    return '{re: a.re - b.re, im: a.im - b.im};
  endfunction

  // Sigma j x, which is j x for the inverse and -j x for the forward transform
  function automatic exact_cplx_t times_j(exact_cplx_t value);
    return Inverse ? '{re: -value.im, im: value.re} : '{re: value.im, im: -value.re};
  endfunction

  function automatic exact_t signed_copy(exact_t value, int sign);
    return (sign > 0) ? value : (sign < 0) ? -value : '0;
  endfunction

  // (cs + j ss) x with cs and ss in {-1, 0, 1}
  function automatic exact_cplx_t rotate(exact_cplx_t value, int cos_sign, int sin_sign);
    exact_cplx_t result;
    result.re = signed_copy(value.re, cos_sign) - signed_copy(value.im, sin_sign);
    result.im = signed_copy(value.re, sin_sign) + signed_copy(value.im, cos_sign);
    return result;
  endfunction

  function automatic exact_cplx_t cplx(logic signed [ExactWidth-1:0] re,
                                       logic signed [ExactWidth-1:0] im);
    return '{re: re, im: im};
  endfunction

  // Layers as exact values, which the registers narrow to the widths of the schedule
  exact_cplx_t layer_in[Steps][Points];
  exact_cplx_t butterfly[Steps][Points];
  exact_cplx_t twiddled[Steps][Points];
  exact_cplx_t radix[Kept];

  info_t [Stages-1:0] info_q;
  logic [Kept-1:0][2*OutWidth-1:0] data_q;

  // Sideband
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      info_q <= '0;
    end else if (advance_i) begin
      info_q <= {info_q[Stages-2:0], info_i};
    end
  end

  assign info_o = info_q[Stages-1];

  // Input
  for (genvar position = 0; position < Points; position++) begin : g_input
    assign layer_in[0][position] = cplx(
        exact_t'($signed(
            data_i[position][2*InWidth-1:InWidth]
        )),
        exact_t'($signed(
            data_i[position][InWidth-1:0]))
    );
  end

  // Radix-4 steps
  for (genvar step = 0; step < Steps; step++) begin : g_step
    localparam int unsigned Length = step_length(step);
    localparam int unsigned Quarter = Length / 4;
    localparam int unsigned Groups = Points / Length;
    localparam int unsigned ButterflyWidth = fft_width(Points, Inverse, 2 * step + 1);
    localparam int unsigned TwiddleWidth = fft_width(Points, Inverse, 2 * step + 2);
    localparam int unsigned Shift = twiddle_shift(Points, Inverse, step);
    localparam exact_t Half = exact_t'(1) <<< (Shift - 1);

    typedef struct packed {
      logic signed [ButterflyWidth-1:0] re;
      logic signed [ButterflyWidth-1:0] im;
    } butterfly_word_t;

    butterfly_word_t [Points-1:0] butterfly_q;

    // Two butterfly layers
    for (genvar group = 0; group < Groups; group++) begin : g_group
      for (genvar index = 0; index < Quarter; index++) begin : g_butterfly
        localparam int unsigned Base = group * Length + index;

        exact_cplx_t a;
        exact_cplx_t b;
        exact_cplx_t c;
        exact_cplx_t d;
        exact_cplx_t t0;
        exact_cplx_t t1;
        exact_cplx_t t2;
        exact_cplx_t t3;

        assign a = layer_in[step][Base];
        assign b = layer_in[step][Base+Quarter];
        assign c = layer_in[step][Base+2*Quarter];
        assign d = layer_in[step][Base+3*Quarter];

        assign t0 = add(a, c);
        assign t1 = sub(a, c);
        assign t2 = add(b, d);
        assign t3 = sub(b, d);

        assign butterfly[step][Base] = add(t0, t2);
        assign butterfly[step][Base+Quarter] = add(t1, times_j(t3));
        assign butterfly[step][Base+2*Quarter] = sub(t0, t2);
        assign butterfly[step][Base+3*Quarter] = sub(t1, times_j(t3));
      end
    end

    always_ff @(posedge clk_i) begin
      if (advance_i) begin
        for (int position = 0; position < Points; position++) begin
          butterfly_q[position].re <= ButterflyWidth'(butterfly[step][position].re);
          butterfly_q[position].im <= ButterflyWidth'(butterfly[step][position].im);
        end
      end
    end

    // Twiddle layer
    for (genvar position = 0; position < Points; position++) begin : g_twiddle
      localparam int unsigned Exponent = twiddle_exponent(step, position);
      localparam int Cos = twiddle_part(Length, Exponent, 1'b0);
      localparam int Sin = Sigma * twiddle_part(Length, Exponent, 1'b1);

      exact_cplx_t value;
      exact_cplx_t product;

      assign value = cplx(exact_t'(butterfly_q[position].re), exact_t'(butterfly_q[position].im));

      if (Cos == 0 || Sin == 0) begin : g_axis
        // A twiddle of 1 or j only scales, but the rounding still applies when the shift is not TwiddleFrac
        exact_cplx_t turned;
        assign turned  = rotate(value, sign_of(Cos), sign_of(Sin));
        assign product = cplx(turned.re <<< TwiddleFrac, turned.im <<< TwiddleFrac);
      end else if (Cos == Sin || Cos == -Sin) begin : g_diagonal
        // Odd multiples of exp(j pi/4) share one constant for both parts
        localparam exact_t Magnitude = exact_t'(Cos < 0 ? -Cos : Cos);
        exact_cplx_t turned;
        assign turned  = rotate(value, sign_of(Cos), sign_of(Sin));
        assign product = cplx(turned.re * Magnitude, turned.im * Magnitude);
      end else begin : g_general
        // Three products, with the data's re + im summed and registered in the butterfly stage. The twiddle
        // stage missed the clock with four, because each butterfly bit then fed two products. The shared
        // product takes whichever of the two parts has fewer signed digits.
        localparam bit ShareCos = signed_digits(Cos) <= signed_digits(Sin);
        localparam exact_t Shared = exact_t'(ShareCos ? Cos : Sin);
        localparam exact_t SumValue = exact_t'(Cos + Sin);
        localparam exact_t DifferenceValue = exact_t'(Sin - Cos);

        butterfly_word_t word;
        logic signed [ButterflyWidth:0] sum_q;
        exact_t shared;

        assign word.re = ButterflyWidth'(butterfly[step][position].re);
        assign word.im = ButterflyWidth'(butterfly[step][position].im);

        always_ff @(posedge clk_i) begin
          if (advance_i) begin
            sum_q <= (ButterflyWidth + 1)'(word.re) + (ButterflyWidth + 1)'(word.im);
          end
        end

        assign shared = exact_t'(sum_q) * Shared;

        if (ShareCos) begin : g_share_cos
          assign product = cplx(shared - value.im * SumValue, shared + value.re * DifferenceValue);
        end else begin : g_share_sin
          assign product = cplx(value.re * SumValue - shared, shared - value.im * DifferenceValue);
        end
      end

      assign twiddled[step][position] = cplx(
          (product.re + Half) >>> Shift, (product.im + Half) >>> Shift
      );
    end

    // Twiddle register, except after the last step, whose products go on to the radix-2 layer
    if (step < Steps - 1) begin : g_twiddle_register
      typedef struct packed {
        logic signed [TwiddleWidth-1:0] re;
        logic signed [TwiddleWidth-1:0] im;
      } twiddle_word_t;

      twiddle_word_t [Points-1:0] twiddle_q;

      always_ff @(posedge clk_i) begin
        if (advance_i) begin
          for (int position = 0; position < Points; position++) begin
            twiddle_q[position].re <= TwiddleWidth'(twiddled[step][position].re);
            twiddle_q[position].im <= TwiddleWidth'(twiddled[step][position].im);
          end
        end
      end

      for (genvar position = 0; position < Points; position++) begin : g_next
        assign layer_in[step+1][position] = cplx(
            exact_t'(twiddle_q[position].re), exact_t'(twiddle_q[position].im)
        );
      end
    end
  end

  // Radix-2 layer, kept bins only
  for (genvar kept = 0; kept < Kept; kept++) begin : g_kept
    localparam int unsigned Position = bin_position(FirstKept + kept);
    localparam int unsigned Pair = Position - Position % 2;

    exact_cplx_t first;
    exact_cplx_t second;

    assign first  = twiddled[Steps-1][Pair];
    assign second = twiddled[Steps-1][Pair+1];

    if (Position % 2 == 0) begin : g_sum
      assign radix[kept] = add(first, second);
    end else begin : g_difference
      assign radix[kept] = sub(first, second);
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      for (int kept = 0; kept < Kept; kept++) begin
        data_q[kept] <= {OutWidth'(radix[kept].re), OutWidth'(radix[kept].im)};
      end
    end
  end

  assign data_o = data_q;

  // Parameters
  if (!(Points == 128 || Points == 32) || Kept == 0 || Kept > Points) begin : g_parameter_check
    $error("cpr_cd_fft: Points must be 128 or 32 and Kept within 1 to Points");
  end

  // Assertions
`ifndef SYNTHESIS
  // The disable terms read the reset as a plain signal, which Verilator takes for a synchronous use
  // verilator lint_off SYNCASYNCNET
  function automatic logic fits(exact_cplx_t value, int unsigned width);
    exact_t re_top;
    exact_t im_top;
    re_top = value.re >>> (width - 1);
    im_top = value.im >>> (width - 1);
    return (re_top == '0 || re_top == '1) && (im_top == '0 || im_top == '1);
  endfunction

  logic [Steps-1:0] butterfly_valid;
  logic [Steps-1:0] butterfly_fits;
  logic [Steps-1:0] twiddle_fits;
  logic radix_fits;

  // A layer is checked while its stage holds a beat, and the first one when it takes a beat
  for (genvar step = 0; step < Steps; step++) begin : g_layer_checks
    localparam int unsigned ButterflyWidth = fft_width(Points, Inverse, 2 * step + 1);
    localparam int unsigned TwiddleWidth = fft_width(Points, Inverse, 2 * step + 2);

    if (step == 0) begin : g_first
      assign butterfly_valid[step] = advance_i && info_i.valid;
    end else begin : g_later
      assign butterfly_valid[step] = info_q[2*step-1].valid;
    end

    always_comb begin
      butterfly_fits[step] = 1'b1;
      twiddle_fits[step]   = 1'b1;
      for (int position = 0; position < Points; position++) begin
        if (!fits(butterfly[step][position], ButterflyWidth)) butterfly_fits[step] = 1'b0;
        if (!fits(twiddled[step][position], TwiddleWidth)) twiddle_fits[step] = 1'b0;
      end
    end

    a_butterflies_fit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        butterfly_valid[step] |-> butterfly_fits[step]);
    a_twiddles_fit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        info_q[2*step].valid |-> twiddle_fits[step]);
  end

  always_comb begin
    radix_fits = 1'b1;
    for (int kept = 0; kept < Kept; kept++) begin
      if (!fits(radix[kept], OutWidth)) radix_fits = 1'b0;
    end
  end

  a_radix_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) info_q[Stages-2].valid |-> radix_fits);
  a_sideband_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !advance_i |=> $stable(info_o));
  a_output_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !advance_i && info_o.valid |=> $stable(
      data_o
  ));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
