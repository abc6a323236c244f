// Modulation removal and the joint X plus Y term
//
// Every derotated symbol is squared, rounded to 13 bits and squared again, which takes the QPSK modulation
// off. The X and Y fourth powers of a lane are then added and negated, so that a well derotated symbol gives
// a positive real term, shifted right by the U shift with rounding and saturated to 12 bits.
module cpr_modrem #(
    parameter cpr_pkg::cpr_cfg_t CFG = cpr_pkg::CPR_CFG_DEFAULT,
    parameter type info_t = cpr_beat_pkg::info_t
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  advance_i,
    input  cpr_pkg::settings_t                    settings_i,
    input  info_t                                 info_i,
    input  cpr_pkg::cplx_symbol_t [CFG.lanes-1:0] x_i,
    input  cpr_pkg::cplx_symbol_t [CFG.lanes-1:0] y_i,
    output info_t                                 info_o,
    output cpr_pkg::cplx_term_t   [CFG.lanes-1:0] term_o
);

  import cpr_pkg::*;

  localparam int unsigned Lanes = CFG.lanes;
  localparam int unsigned Stages = LatencyModrem;

  localparam int unsigned ExactSquareWidth = 2 * SymbolWidth + 1;
  localparam int unsigned SquareShift = 6;
  localparam int unsigned SquareWidth = 13;
  localparam int unsigned FourthWidth = 2 * SquareWidth + 1;
  localparam int unsigned JointWidth = FourthWidth + 1;
  localparam int unsigned ShiftWidth = 4;

  typedef logic signed [ExactSquareWidth-1:0] exact_square_t;
  typedef logic signed [SquareWidth-1:0] square_t;
  typedef logic signed [FourthWidth-1:0] fourth_t;
  typedef logic signed [JointWidth-1:0] joint_t;
  typedef logic [ShiftWidth-1:0] shift_t;

  typedef struct packed {
    square_t re;
    square_t im;
  } cplx_square_t;

  typedef struct packed {
    fourth_t re;
    fourth_t im;
  } cplx_fourth_t;

  localparam symbol_t MaxSymbol = 362;
  localparam exact_square_t SquareRound = exact_square_t'(1) << (SquareShift - 1);
  localparam joint_t TermMax = joint_t'(2 ** (TermWidth - 1) - 1);
  localparam joint_t TermMin = -joint_t'(2 ** (TermWidth - 1));

  // QPSK fourth power, the square rounded to 13 bits, then squared exactly
  function automatic square_t round_square(exact_square_t value);
    return square_t'((value + SquareRound) >>> SquareShift);
  endfunction

  function automatic cplx_square_t qpsk_square(cplx_symbol_t symbol);
    cplx_square_t square;
    square.re = round_square(symbol.re * symbol.re - symbol.im * symbol.im);
    square.im = round_square((symbol.re * symbol.im) <<< 1);
    return square;
  endfunction

  function automatic cplx_fourth_t qpsk_fourth(cplx_square_t square);
    cplx_fourth_t fourth;
    fourth.re = square.re * square.re - square.im * square.im;
    fourth.im = (square.re * square.im) <<< 1;
    return fourth;
  endfunction

  // Joint term, negated, rounded by the U shift and saturated
  function automatic term_t joint_term(fourth_t x, fourth_t y, shift_t shift);
    joint_t sum;
    joint_t rounded;
    sum = -joint_t'(x) - joint_t'(y) + ((joint_t'(1) << shift) >>> 1);
    rounded = sum >>> shift;
    if (rounded > TermMax) begin
      return term_t'(TermMax);
    end else if (rounded < TermMin) begin
      return term_t'(TermMin);
    end
    return term_t'(rounded);
  endfunction

  logic unused_settings;
  logic shift_switch;
  shift_t u_shift_q;
  shift_t u_shift;
  shift_t shift_q[Stages-1];

  info_t info_q[Stages];

  cplx_square_t [Lanes-1:0] x_square;
  cplx_square_t [Lanes-1:0] y_square;
  cplx_square_t [Lanes-1:0] x_square_q;
  cplx_square_t [Lanes-1:0] y_square_q;

  cplx_fourth_t [Lanes-1:0] x_fourth;
  cplx_fourth_t [Lanes-1:0] y_fourth;
  cplx_fourth_t [Lanes-1:0] x_fourth_q;
  cplx_fourth_t [Lanes-1:0] y_fourth_q;

  cplx_term_t [Lanes-1:0] term;
  cplx_term_t [Lanes-1:0] term_q;

  // Only the U shift is used here
  assign unused_settings = ^settings_i;

  // Active U shift
  // The tagged beat takes the shadow shift as it enters, and the shift then travels with the beat.
  assign shift_switch = info_i.valid && info_i.est_switch;
  assign u_shift = shift_switch ? settings_i.u_shift : u_shift_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      u_shift_q <= SettingsReset.u_shift;
    end else if (advance_i && shift_switch) begin
      u_shift_q <= settings_i.u_shift;
    end
  end

  // Sideband and shift
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int stage = 0; stage < Stages; stage++) begin
        info_q[stage] <= '0;
      end
      for (int stage = 0; stage < Stages - 1; stage++) begin
        shift_q[stage] <= SettingsReset.u_shift;
      end
    end else if (advance_i) begin
      info_q[0]  <= info_i;
      shift_q[0] <= u_shift;
      for (int stage = 1; stage < Stages; stage++) begin
        info_q[stage] <= info_q[stage-1];
      end
      for (int stage = 1; stage < Stages - 1; stage++) begin
        shift_q[stage] <= shift_q[stage-1];
      end
    end
  end

  assign info_o = info_q[Stages-1];

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    // Symbol fourth power
    assign x_square[lane] = qpsk_square(x_i[lane]);
    assign y_square[lane] = qpsk_square(y_i[lane]);
    assign x_fourth[lane] = qpsk_fourth(x_square_q[lane]);
    assign y_fourth[lane] = qpsk_fourth(y_square_q[lane]);

    // Joint term
    assign term[lane].re  = joint_term(x_fourth_q[lane].re, y_fourth_q[lane].re, shift_q[Stages-2]);
    assign term[lane].im  = joint_term(x_fourth_q[lane].im, y_fourth_q[lane].im, shift_q[Stages-2]);
  end

  // Datapath stages
  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      x_square_q <= x_square;
      y_square_q <= y_square;

      x_fourth_q <= x_fourth;
      y_fourth_q <= y_fourth;

      term_q     <= term;
    end
  end

  assign term_o = term_q;

  // Assertions
`ifndef SYNTHESIS
  // Beyond this box the rounded square no longer fits its 13 bits
  function automatic bit symbols_in_range(cplx_symbol_t [Lanes-1:0] beat);
    bit in_range;
    in_range = 1'b1;
    for (int lane = 0; lane < Lanes; lane++) begin
      in_range &= beat[lane].re <= MaxSymbol && beat[lane].re >= -MaxSymbol;
      in_range &= beat[lane].im <= MaxSymbol && beat[lane].im >= -MaxSymbol;
    end
    return in_range;
  endfunction

  logic beat_enters;
  logic switch_enters;
  logic input_in_range;

  assign beat_enters = advance_i && info_i.valid;
  assign switch_enters = advance_i && shift_switch;
  assign input_in_range = symbols_in_range(x_i) && symbols_in_range(y_i);

  a_shift_only_on_switch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !switch_enters |=> $stable(u_shift_q));
  a_info_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !advance_i |=> $stable(info_o));
  a_term_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !advance_i |=> $stable(term_o));
  a_symbols_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_enters |-> input_in_range);
`endif

endmodule
