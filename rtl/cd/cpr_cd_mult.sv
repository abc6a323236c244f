// The spectral multiply forms Z(k) = round_10(X(k) H(k)) for all bins of both polarizations with the active
// bank, which sits in flip-flops and is read in full each cycle. Stage 1 recodes the spectra into radix-4
// digits, and stage 2 forms the partial products of those digits with the bank by hand and sums them. The bank
// loads from the shadow bank at the advancing edge at which a tagged slot enters stage 1, so the slot ahead,
// which leaves stage 1 at that edge, still sees the old bank and the tagged slot sees the new one.
module cpr_cd_mult #(
    parameter cpr_cd_pkg::cpr_cd_cfg_t CFG = cpr_cd_pkg::CPR_CD_CFG_DEFAULT
) (
    input logic clk_i,
    input logic rst_ni,
    input logic advance_i,
    input cpr_cd_pkg::info_t info_i,
    input logic [CFG.points-1:0][2*cpr_cd_pkg::fft_out_width(CFG.points, 1'b0)-1:0] spec_x_i,
    input logic [CFG.points-1:0][2*cpr_cd_pkg::fft_out_width(CFG.points, 1'b0)-1:0] spec_y_i,
    input cpr_cd_pkg::cplx_coef_t [CFG.points-1:0] shadow_i,
    output cpr_cd_pkg::info_t info_o,
    output logic [CFG.points-1:0][2*cpr_cd_pkg::fft_width(CFG.points, 1'b1, 0)-1:0] product_x_o,
    output logic [CFG.points-1:0][2*cpr_cd_pkg::fft_width(CFG.points, 1'b1, 0)-1:0] product_y_o,
    output cpr_cd_pkg::cplx_coef_t [CFG.points-1:0] active_o,
    output logic load_o
);

  import cpr_cd_pkg::*;

  localparam int unsigned Points = CFG.points;
  localparam int unsigned Polarizations = 2;
  localparam int unsigned SpecWidth = fft_out_width(Points, 1'b0);
  localparam int unsigned ProductWidth = fft_width(Points, 1'b1, 0);
  // Two exact products and the rounding constant, before the shift
  localparam int unsigned SumWidth = SpecWidth + CoefWidth + 1;
  localparam int unsigned ShiftedWidth = SumWidth - CoefFrac;
  localparam int unsigned Digits = (SpecWidth + 1) / 2;
  localparam int unsigned MultipleWidth = CoefWidth + 1;

  typedef logic signed [SpecWidth-1:0] spec_part_t;
  typedef logic signed [ProductWidth-1:0] product_part_t;
  typedef logic signed [SumWidth-1:0] sum_t;
  typedef logic signed [ShiftedWidth-1:0] shifted_t;
  typedef logic signed [2*Digits-1:0] digit_word_t;
  typedef logic signed [MultipleWidth-1:0] multiple_t;
  typedef struct packed {
    spec_part_t re;
    spec_part_t im;
  } cplx_spec_t;
  typedef struct packed {
    product_part_t re;
    product_part_t im;
  } cplx_product_t;
  typedef struct packed {
    logic negative;
    logic one;
    logic two;
  } digit_t;
  typedef digit_t [Digits-1:0] digits_t;
  typedef struct packed {
    digits_t re;
    digits_t im;
  } cplx_digits_t;
  typedef cplx_spec_t [Polarizations-1:0][Points-1:0] spectra_t;
  typedef cplx_digits_t [Polarizations-1:0][Points-1:0] recoded_t;
  typedef cplx_product_t [Polarizations-1:0][Points-1:0] products_t;
  typedef cplx_coef_t [Points-1:0] bank_t;

  function automatic bank_t delay_bank();
    bank_t bank;
    for (int unsigned k = 0; k < Points; k++) begin
      bank[k] = delay_coef(Points, k);
    end
    return bank;
  endfunction

  // Radix-4 digits, each -2 to 2
  function automatic digits_t recode(spec_part_t value);
    digits_t digits;
    logic [2*Digits:0] bits;
    bits = {digit_word_t'(value), 1'b0};
    for (int unsigned d = 0; d < Digits; d++) begin
      digits[d].negative = bits[2*d+2];
      digits[d].one = bits[2*d+1] ^ bits[2*d];
      digits[d].two = (bits[2*d+2] && !bits[2*d+1] && !bits[2*d]) ||
          (!bits[2*d+2] && bits[2*d+1] && bits[2*d]);
    end
    return digits;
  endfunction

  // Partial products of one real product, negated if asked. A negative row is the one's complement of its
  // multiple, with the missing one added at the row's LSB. We flip the sign bit of each row instead of
  // extending it, which adds 2^(MultipleWidth-1) per row, and take that back in the sum's offset.
  function automatic sum_t partial_rows(digits_t digits, coef_t coef, logic negate);
    sum_t rows;
    sum_t ones;
    rows = '0;
    ones = '0;
    for (int unsigned d = 0; d < Digits; d++) begin
      logic negative;
      multiple_t multiple;
      multiple_t row;
      logic [MultipleWidth-1:0] biased;
      negative = digits[d].negative ^ negate;
      multiple = digits[d].one ? multiple_t'(coef) : digits[d].two ? multiple_t'(coef) <<< 1 : '0;
      row = multiple ^ {MultipleWidth{negative}};
      biased = {!row[MultipleWidth-1], row[MultipleWidth-2:0]};
      rows = rows + (sum_t'(biased) << (2 * d));
      ones[2*d] = negative;
    end
    return rows + ones;
  endfunction

  function automatic sum_t row_bias();
    sum_t bias;
    bias = '0;
    for (int unsigned d = 0; d < Digits; d++) begin
      bias = bias + (sum_t'(1) << (MultipleWidth - 1 + 2 * d));
    end
    return bias;
  endfunction

  localparam bank_t DelayBank = delay_bank();
  localparam sum_t Half = sum_t'(1) <<< (CoefFrac - 1);
  // Rounding constant less the row bias of both products
  localparam sum_t Offset = Half - 2 * row_bias();

  localparam shifted_t ProductMax = shifted_t'(2 ** (ProductWidth - 1) - 1);
  localparam shifted_t ProductMin = shifted_t'(-(2 ** (ProductWidth - 1)));

  info_t first_info_q;
  info_t second_info_q;
  spectra_t spectra;
  recoded_t recoded;
  recoded_t recoded_q;
  products_t products;
  products_t products_q;
  (* keep *) bank_t active_x_q;
  (* keep *) bank_t active_y_q;
  bank_t [Polarizations-1:0] banks;
  logic load;
  logic [Polarizations-1:0][Points-1:0] overflow;

  // Bank load
  assign load   = advance_i && info_i.apply;
  assign load_o = load;

  // The bank is held once per polarization, so that each bank bit drives the partial products of one
  // polarization only. Both copies are kept, because synthesis would otherwise join the equal registers.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_x_q <= DelayBank;
      active_y_q <= DelayBank;
    end else if (load) begin
      active_x_q <= shadow_i;
      active_y_q <= shadow_i;
    end
  end

  assign banks[0] = active_x_q;
  assign banks[1] = active_y_q;
  assign active_o = active_x_q;

  // Sideband
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_info_q  <= '0;
      second_info_q <= '0;
    end else if (advance_i) begin
      first_info_q  <= info_i;
      second_info_q <= first_info_q;
    end
  end

  assign info_o = second_info_q;

  // Stage 1: recoded spectra
  assign spectra[0] = spec_x_i;
  assign spectra[1] = spec_y_i;

  always_comb begin
    for (int unsigned p = 0; p < Polarizations; p++) begin
      for (int unsigned k = 0; k < Points; k++) begin
        recoded[p][k].re = recode(spectra[p][k].re);
        recoded[p][k].im = recode(spectra[p][k].im);
      end
    end
  end

  cpr_pipe #(
      .Depth (1),
      .data_t(recoded_t)
  ) u_spectra (
      .clk_i(clk_i),
      .advance_i(advance_i),
      .data_i(recoded),
      .data_o(recoded_q)
  );

  // Stage 2: partial products, sums and rounding
  always_comb begin
    for (int unsigned p = 0; p < Polarizations; p++) begin
      for (int unsigned k = 0; k < Points; k++) begin
        sum_t re_sum;
        sum_t im_sum;
        shifted_t re_shifted;
        shifted_t im_shifted;
        re_sum = partial_rows(recoded_q[p][k].re, banks[p][k].re, 1'b0) +
            partial_rows(recoded_q[p][k].im, banks[p][k].im, 1'b1) + Offset;
        im_sum = partial_rows(recoded_q[p][k].re, banks[p][k].im, 1'b0) +
            partial_rows(recoded_q[p][k].im, banks[p][k].re, 1'b0) + Offset;
        re_shifted = shifted_t'(re_sum >>> CoefFrac);
        im_shifted = shifted_t'(im_sum >>> CoefFrac);
        products[p][k].re = product_part_t'(re_shifted);
        products[p][k].im = product_part_t'(im_shifted);
        overflow[p][k] = re_shifted > ProductMax || re_shifted < ProductMin ||
            im_shifted > ProductMax || im_shifted < ProductMin;
      end
    end
  end

  cpr_pipe #(
      .Depth (1),
      .data_t(products_t)
  ) u_products (
      .clk_i(clk_i),
      .advance_i(advance_i),
      .data_i(products),
      .data_o(products_q)
  );

  assign product_x_o = products_q[0];
  assign product_y_o = products_q[1];

  // Assertions
`ifndef SYNTHESIS
  // The disable terms read the reset as a plain signal, which Verilator takes for a synchronous use
  // verilator lint_off SYNCASYNCNET

  // Loads since reset, and the count that the slot in stage 1 must be multiplied with. Both are registered
  // so that the check reads no $past of a combinational value.
  logic [7:0] bank_epoch_q;
  logic [7:0] first_epoch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_epoch_q  <= '0;
      first_epoch_q <= '0;
    end else begin
      if (load) bank_epoch_q <= bank_epoch_q + 1'b1;
      if (advance_i) first_epoch_q <= bank_epoch_q + 8'(load);
    end
  end

  function automatic digit_word_t digit_value(digits_t digits);
    digit_word_t value;
    value = '0;
    for (int unsigned d = 0; d < Digits; d++) begin
      digit_word_t magnitude;
      magnitude = digits[d].one ? digit_word_t'(1) : digits[d].two ? digit_word_t'(2) : '0;
      value = value + ((digits[d].negative ? -magnitude : magnitude) <<< (2 * d));
    end
    return value;
  endfunction

  // Spectra of the slot in stage 1, as taken and as its digits give them back with the selects that the
  // partial products use
  spectra_t taken_q;
  spectra_t decoded;

  always_ff @(posedge clk_i) begin
    if (advance_i) taken_q <= spectra;
  end

  always_comb begin
    for (int unsigned p = 0; p < Polarizations; p++) begin
      for (int unsigned k = 0; k < Points; k++) begin
        decoded[p][k].re = spec_part_t'(digit_value(recoded_q[p][k].re));
        decoded[p][k].im = spec_part_t'(digit_value(recoded_q[p][k].im));
      end
    end
  end

  a_load_is_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_o == (advance_i && info_i.apply));
  a_bank_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !load_o |=> $stable(active_o));
  a_bank_loaded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_o |=> active_o == $past(shadow_i));
  a_bank_copies_equal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) active_y_q == active_x_q);
  a_one_bank_per_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      advance_i |-> bank_epoch_q == first_epoch_q);
  a_first_info_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !advance_i |=> $stable(first_info_q));
  a_second_info_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !advance_i |=> $stable(second_info_q));
  a_first_info_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) advance_i |=> first_info_q == $past(
      info_i
  ));
  a_second_info_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) advance_i |=> second_info_q == $past(
      first_info_q
  ));
  a_digits_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) first_info_q.valid |-> decoded == taken_q);
  a_products_fit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      advance_i && first_info_q.valid |-> overflow == '0);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
