// Modulation removal and the joint X plus Y term
//
// Every derotated symbol is squared, rounded to 13 bits and squared again, which takes the QPSK modulation
// off. In 16QAM mode the power of the symbol sorts it into a ring, and we scale down the fourth power of an
// outer symbol and drop that of a middle one. The X and Y terms of a lane are then added, negated so that a
// well derotated symbol gives a positive real term, shifted right by the U shift with rounding and saturated
// to 12 bits. Symbol settings switch at the frame-start lane of the tagged beat.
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
    output logic                                  est_switch_next_o,
    output cpr_pkg::cplx_term_t   [CFG.lanes-1:0] term_o
);

  import cpr_pkg::*;

  localparam int unsigned Lanes = CFG.lanes;
  localparam int unsigned Stages = LatencyModrem;

  localparam int unsigned ExactSquareWidth = 2 * SymbolWidth + 1;
  localparam int unsigned PowerWidth = 2 * SymbolWidth;
  localparam int unsigned SquareShift = 6;
  localparam int unsigned SquareWidth = 13;
  localparam int unsigned FourthWidth = 2 * SquareWidth + 1;
  localparam int unsigned JointWidth = FourthWidth + 1;
  localparam int unsigned ShiftWidth = 4;
  localparam int unsigned OuterShiftWidth = 3;

  typedef logic signed [ExactSquareWidth-1:0] exact_square_t;
  typedef logic [PowerWidth-1:0] power_t;
  typedef logic signed [SquareWidth-1:0] square_t;
  typedef logic signed [FourthWidth-1:0] fourth_t;
  typedef logic signed [JointWidth-1:0] joint_t;
  typedef logic [ShiftWidth-1:0] shift_t;
  typedef logic [OuterShiftWidth-1:0] outer_shift_t;

  typedef struct packed {
    square_t re;
    square_t im;
  } cplx_square_t;

  typedef struct packed {
    fourth_t re;
    fourth_t im;
  } cplx_fourth_t;

  // Ring of a 16QAM symbol, both clear for QPSK and for the inner ring
  typedef struct packed {
    logic outer;
    logic middle;
  } ring_t;

  typedef struct packed {
    cplx_square_t square;
    ring_t ring;
  } symbol_square_t;

  typedef struct packed {
    logic mod_16qam;
    logic [RingWidth-1:0] ring_inner;
    logic [RingWidth-1:0] ring_outer;
    outer_shift_t outer_shift;
  } symbol_settings_t;

  // Shifts of a beat in flight, for the lanes below and from the frame-start lane
  typedef struct packed {
    shift_t u_shift_low;
    shift_t u_shift_high;
    outer_shift_t outer_shift_low;
    outer_shift_t outer_shift_high;
  } beat_shifts_t;

  localparam symbol_t MaxSymbol = 362;
  localparam exact_square_t SquareRound = exact_square_t'(1) << (SquareShift - 1);
  localparam joint_t TermMax = joint_t'(2 ** (TermWidth - 1) - 1);
  localparam joint_t TermMin = -joint_t'(2 ** (TermWidth - 1));

  localparam symbol_settings_t SymbolSettingsReset = '{
      mod_16qam: SettingsReset.mod_16qam,
      ring_inner: SettingsReset.ring_inner,
      ring_outer: SettingsReset.ring_outer,
      outer_shift: SettingsReset.outer_shift
  };

  // Square rounded to 13 bits, and the ring from the exact squares
  function automatic square_t round_square(exact_square_t value);
    return square_t'((value + SquareRound) >>> SquareShift);
  endfunction

  function automatic symbol_square_t square_symbol(cplx_symbol_t symbol, logic mod_16qam,
                                                   logic [RingWidth-1:0] ring_inner,
                                                   logic [RingWidth-1:0] ring_outer);
    exact_square_t re_square;
    exact_square_t im_square;
    exact_square_t product;
    power_t power;
    symbol_square_t result;
    re_square = exact_square_t'(symbol.re) * exact_square_t'(symbol.re);
    im_square = exact_square_t'(symbol.im) * exact_square_t'(symbol.im);
    product = exact_square_t'(symbol.re) * exact_square_t'(symbol.im);
    power = power_t'(re_square + im_square);
    result.square.re = round_square(re_square - im_square);
    result.square.im = round_square(product <<< 1);

    // A power both below the inner and at or above the outer threshold counts as outer
    result.ring.outer = mod_16qam && power >= power_t'(ring_outer);
    result.ring.middle = mod_16qam && !result.ring.outer && power >= power_t'(ring_inner);
    return result;
  endfunction

  // Fourth power, with the rounding offset of an outer symbol folded into the sum
  function automatic fourth_t outer_round(outer_shift_t shift);
    return (fourth_t'(1) << shift) >>> 1;
  endfunction

  function automatic cplx_fourth_t fourth_power(cplx_square_t square, fourth_t round);
    cplx_fourth_t fourth;
    fourth.re = square.re * square.re - square.im * square.im + round;
    fourth.im = ((square.re * square.im) <<< 1) + round;
    return fourth;
  endfunction

  // Ring weighting, outer shifted and middle dropped
  function automatic fourth_t weigh(fourth_t value, ring_t ring, outer_shift_t shift);
    if (ring.middle) begin
      return '0;
    end else if (ring.outer) begin
      return value >>> shift;
    end
    return value;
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

  function automatic shift_t larger_shift(shift_t first, shift_t second);
    return first > second ? first : second;
  endfunction

  logic unused_settings;
  logic symbol_switch;
  logic estimator_switch;
  symbol_settings_t shadow_symbol;
  symbol_settings_t symbol_q;
  symbol_settings_t symbol_high;
  shift_t u_shift_q;
  beat_shifts_t beat_shifts;
  beat_shifts_t shifts_q[Stages-1];

  info_t info_q[Stages];
  logic est_switch_next_q;

  symbol_settings_t [Lanes-1:0] lane_symbol;
  symbol_square_t [Lanes-1:0] x_square;
  symbol_square_t [Lanes-1:0] y_square;
  symbol_square_t [Lanes-1:0] x_square_q;
  symbol_square_t [Lanes-1:0] y_square_q;

  cplx_fourth_t [Lanes-1:0] x_fourth;
  cplx_fourth_t [Lanes-1:0] y_fourth;
  cplx_fourth_t [Lanes-1:0] x_fourth_q;
  cplx_fourth_t [Lanes-1:0] y_fourth_q;
  ring_t [Lanes-1:0] x_ring_q;
  ring_t [Lanes-1:0] y_ring_q;

  cplx_term_t [Lanes-1:0] term;
  cplx_term_t [Lanes-1:0] term_q;

  // Only the U shift and the 16QAM settings are used here
  assign unused_settings = ^settings_i;

  assign shadow_symbol = '{
          mod_16qam: settings_i.mod_16qam,
          ring_inner: settings_i.ring_inner,
          ring_outer: settings_i.ring_outer,
          outer_shift: settings_i.outer_shift
      };

  // Active settings
  // The tagged beat takes the shadow values as it enters, and its shifts then travel with it.
  assign symbol_switch = info_i.valid && info_i.sym_switch;
  assign estimator_switch = info_i.valid && info_i.est_switch;
  assign symbol_high = symbol_switch ? shadow_symbol : symbol_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      symbol_q <= SymbolSettingsReset;
    end else if (advance_i && symbol_switch) begin
      symbol_q <= shadow_symbol;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      u_shift_q <= SettingsReset.u_shift;
    end else if (advance_i && estimator_switch) begin
      u_shift_q <= settings_i.u_shift;
    end
  end

  // Shifts of the entering beat
  // When the symbol settings switch in mid-beat, the U shift changes only with the next beat. Until then the
  // lanes from the frame start take the larger of the two shifts, to keep large terms out of the filter.
  always_comb begin
    beat_shifts.u_shift_low  = estimator_switch ? settings_i.u_shift : u_shift_q;
    beat_shifts.u_shift_high = beat_shifts.u_shift_low;
    if (symbol_switch && !estimator_switch) begin
      beat_shifts.u_shift_high = larger_shift(u_shift_q, settings_i.u_shift);
    end
    beat_shifts.outer_shift_low  = symbol_q.outer_shift;
    beat_shifts.outer_shift_high = symbol_high.outer_shift;
  end

  // Sideband and shifts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int stage = 0; stage < Stages; stage++) begin
        info_q[stage] <= '0;
      end
      est_switch_next_q <= 1'b0;
      for (int stage = 0; stage < Stages - 1; stage++) begin
        shifts_q[stage] <= '{
            u_shift_low: SettingsReset.u_shift,
            u_shift_high: SettingsReset.u_shift,
            outer_shift_low: SettingsReset.outer_shift,
            outer_shift_high: SettingsReset.outer_shift
        };
      end
    end else if (advance_i) begin
      info_q[0]   <= info_i;
      shifts_q[0] <= beat_shifts;
      for (int stage = 1; stage < Stages; stage++) begin
        info_q[stage] <= info_q[stage-1];
      end
      for (int stage = 1; stage < Stages - 1; stage++) begin
        shifts_q[stage] <= shifts_q[stage-1];
      end
      est_switch_next_q <= info_q[Stages-3].valid && info_q[Stages-3].est_switch;
    end
  end

  // Estimator switch of the next beat out, a cycle early for the first scan weight of the filter
  assign info_o = info_q[Stages-1];
  assign est_switch_next_o = est_switch_next_q;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    localparam lane_t LaneIndex = lane_t'(lane);

    logic high_entry;
    logic high_fourth;
    logic high_joint;
    outer_shift_t fourth_shift;
    outer_shift_t weigh_shift;
    shift_t u_shift;

    // Lane at or above the frame start of its beat
    assign high_entry = LaneIndex >= info_i.sym_switch_lane;
    assign high_fourth = LaneIndex >= info_q[0].sym_switch_lane;
    assign high_joint = LaneIndex >= info_q[Stages-2].sym_switch_lane;

    // Square and ring
    assign lane_symbol[lane] = high_entry ? symbol_high : symbol_q;
    assign x_square[lane] = square_symbol(
        x_i[lane],
        lane_symbol[lane].mod_16qam,
        lane_symbol[lane].ring_inner,
        lane_symbol[lane].ring_outer
    );
    assign y_square[lane] = square_symbol(
        y_i[lane],
        lane_symbol[lane].mod_16qam,
        lane_symbol[lane].ring_inner,
        lane_symbol[lane].ring_outer
    );

    // Fourth power
    assign fourth_shift = high_fourth ? shifts_q[0].outer_shift_high : shifts_q[0].outer_shift_low;
    assign x_fourth[lane] = fourth_power(
        x_square_q[lane].square, x_square_q[lane].ring.outer ? outer_round(fourth_shift) : '0
    );
    assign y_fourth[lane] = fourth_power(
        y_square_q[lane].square, y_square_q[lane].ring.outer ? outer_round(fourth_shift) : '0
    );

    // Joint term
    assign weigh_shift = high_joint ? shifts_q[Stages-2].outer_shift_high :
        shifts_q[Stages-2].outer_shift_low;
    assign u_shift = high_joint ? shifts_q[Stages-2].u_shift_high : shifts_q[Stages-2].u_shift_low;
    assign term[lane].re = joint_term(
        weigh(
            x_fourth_q[lane].re, x_ring_q[lane], weigh_shift
        ),
        weigh(
            y_fourth_q[lane].re, y_ring_q[lane], weigh_shift
        ),
        u_shift
    );
    assign term[lane].im = joint_term(
        weigh(
            x_fourth_q[lane].im, x_ring_q[lane], weigh_shift
        ),
        weigh(
            y_fourth_q[lane].im, y_ring_q[lane], weigh_shift
        ),
        u_shift
    );
  end

  // Datapath stages
  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      x_square_q <= x_square;
      y_square_q <= y_square;

      for (int lane = 0; lane < Lanes; lane++) begin
        x_ring_q[lane] <= x_square_q[lane].ring;
        y_ring_q[lane] <= y_square_q[lane].ring;
      end
      x_fourth_q <= x_fourth;
      y_fourth_q <= y_fourth;

      term_q <= term;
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
  logic shift_switch_enters;
  logic symbol_switch_enters;
  logic input_in_range;
  logic switch_lane_valid;

  assign beat_enters = advance_i && info_i.valid;
  assign shift_switch_enters = advance_i && estimator_switch;
  assign symbol_switch_enters = advance_i && symbol_switch;
  assign input_in_range = symbols_in_range(x_i) && symbols_in_range(y_i);
  assign switch_lane_valid = int'(info_i.sym_switch_lane) < Lanes &&
      (info_i.sym_switch_lane != '0 || info_i.est_switch);

  a_shift_only_on_switch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !shift_switch_enters |=> $stable(
      u_shift_q
  ));
  a_symbol_only_on_switch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !symbol_switch_enters |=> $stable(
      symbol_q
  ));
  // A frame start in lane 0 also switches the estimator settings
  a_switch_lane :
  assert property (@(posedge clk_i) disable iff (!rst_ni) symbol_switch_enters |-> switch_lane_valid);
  a_info_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !advance_i |=> $stable(info_o));
  a_switch_next_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      est_switch_next_o == (info_q[Stages-2].valid && info_q[Stages-2].est_switch));
  a_term_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !advance_i |=> $stable(term_o));
  a_symbols_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_enters |-> input_in_range);
`endif

endmodule
