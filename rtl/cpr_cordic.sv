// Pipelined vectoring CORDIC that gives the arg of a 20-bit vector, and 0 for a zero vector. The first stage
// folds the vector into the right half-plane, and each of the next five stages runs two iterations. Such a
// stage sums both outcomes of its second iteration straight from its registered input, while an adder of its
// own finds the sign of the middle Y, which only selects. Only the angle is kept, so the last stage takes
// iteration 10 only as far as the sign of Y and selects one of two values of z, rounded to OutputWidth bits.
module cpr_cordic
  import cpr_pkg::*;
#(
    parameter int unsigned OutputWidth = AngleWidth
) (
    input  logic                             clk_i,
    input  logic                             advance_i,
    input  cplx_estimate_t                   estimate_i,
    output logic signed    [OutputWidth-1:0] angle_o
);

  localparam int unsigned Iterations = 12;
  localparam int unsigned IterationsPerStage = 2;
  localparam int unsigned IterationStages = Iterations / IterationsPerStage;
  localparam int unsigned LastShift = Iterations - IterationsPerStage;
  localparam int unsigned VectorWidth = 22;
  localparam int unsigned TurnWidth = 16;
  localparam int unsigned RoundShift = TurnWidth - OutputWidth;

  typedef logic signed [VectorWidth-1:0] vector_t;
  typedef logic [TurnWidth-1:0] turn_t;
  typedef logic signed [OutputWidth-1:0] angle_t;

  typedef struct packed {
    vector_t x;
    vector_t y;
    turn_t   z;
    logic    zero;
  } cordic_state_t;

  // atan(2^-i) in units of 2^-16 turn
  localparam turn_t Arctan[Iterations] = '{
      16'd8192,
      16'd4836,
      16'd2555,
      16'd1297,
      16'd651,
      16'd326,
      16'd163,
      16'd81,
      16'd41,
      16'd20,
      16'd10,
      16'd5
  };

  localparam turn_t HalfTurn = turn_t'(1) << (TurnWidth - 1);
  localparam turn_t RoundHalf = turn_t'((1 << RoundShift) >> 1);

  // Rounded z steps of the last two iterations
  localparam turn_t LastUpThenUp = Arctan[LastShift] + Arctan[LastShift+1] + RoundHalf;
  localparam turn_t LastUpThenDown = Arctan[LastShift] - Arctan[LastShift+1] + RoundHalf;
  localparam turn_t LastDownThenUp = Arctan[LastShift+1] - Arctan[LastShift] + RoundHalf;
  localparam turn_t LastDownThenDown = RoundHalf - Arctan[LastShift] - Arctan[LastShift+1];

  // Four vectors and two single bits, summed by two carry-save levels and one carry chain. The bits fill
  // the empty low ends of the two carry vectors.
  function automatic vector_t sum_four(vector_t first, vector_t second, vector_t third,
                                       vector_t fourth, logic [1:0] bits);
    vector_t partial_sum;
    vector_t partial_carry;
    vector_t majority;
    partial_sum = first ^ second ^ third;
    majority = (first & second) | (first & third) | (second & third);
    partial_carry = (majority << 1) | vector_t'(bits[0]);
    majority = (partial_sum & partial_carry) | (partial_sum & fourth) | (partial_carry & fourth);
    partial_sum = partial_sum ^ partial_carry ^ fourth;
    partial_carry = (majority << 1) | vector_t'(bits[1]);
    return partial_sum + partial_carry;
  endfunction

  cordic_state_t start;
  cordic_state_t stage_q[IterationStages];
  angle_t angle_d;
  angle_t angle_q;

  // Fold into the right half-plane
  always_comb begin
    start.zero = (estimate_i.re == '0) && (estimate_i.im == '0);
    if (estimate_i.re[EstimateWidth-1]) begin
      start.x = -vector_t'(estimate_i.re);
      start.y = -vector_t'(estimate_i.im);
      start.z = HalfTurn;
    end else begin
      start.x = vector_t'(estimate_i.re);
      start.y = vector_t'(estimate_i.im);
      start.z = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      stage_q[0] <= start;
    end
  end

  // Iterations, two a stage
  for (genvar s = 1; s < IterationStages; s++) begin : g_stage
    localparam int unsigned Shift = IterationsPerStage * s - IterationsPerStage;
    localparam int unsigned NextShift = Shift + 1;

    // Both z steps of the stage, after a first step up or down
    localparam turn_t UpThenUp = Arctan[Shift] + Arctan[NextShift];
    localparam turn_t UpThenDown = Arctan[Shift] - Arctan[NextShift];
    localparam turn_t DownThenUp = Arctan[NextShift] - Arctan[Shift];
    localparam turn_t DownThenDown = turn_t'(0) - UpThenUp;

    cordic_state_t current;
    cordic_state_t after_up;
    cordic_state_t after_down;
    cordic_state_t stage_d;
    logic y_negative;
    logic middle_negative;
    vector_t x_addend;
    vector_t y_addend;
    logic x_carry;
    logic y_carry;
    vector_t x_half;
    vector_t y_half;
    vector_t x_addend_half;
    vector_t y_addend_half;
    logic x_low_carry;
    logic y_low_carry;
    vector_t middle_y;
    logic [NextShift:0] x_low;
    logic [NextShift:0] y_low;

    // First iteration as x + x_addend + x_carry and y + y_addend + y_carry
    always_comb begin
      current = stage_q[s-1];
      y_negative = current.y[VectorWidth-1];
      x_addend = y_negative ? ~(current.y >>> Shift) : current.y >>> Shift;
      y_addend = y_negative ? current.x >>> Shift : ~(current.x >>> Shift);
      x_carry = y_negative;
      y_carry = !y_negative;
    end

    // Middle values shifted for the second iteration
    // We split each shift of a sum as floor((a + b) / 2^k) = (a >> k) + (b >> k) + c, with c the carry out
    // of the low k bits of a + b, so that no carry chain comes first.
    always_comb begin
      x_low = {1'b0, current.x[Shift:0]} + {1'b0, x_addend[Shift:0]} + (NextShift + 1)'(x_carry);
      y_low = {1'b0, current.y[Shift:0]} + {1'b0, y_addend[Shift:0]} + (NextShift + 1)'(y_carry);
      x_low_carry = x_low[NextShift];
      y_low_carry = y_low[NextShift];
      x_half = current.x >>> NextShift;
      y_half = current.y >>> NextShift;
      x_addend_half = x_addend >>> NextShift;
      y_addend_half = y_addend >>> NextShift;
    end

    // Sign of the middle Y, beside both outcomes of the second iteration
    always_comb begin
      middle_y = current.y + y_addend + vector_t'(y_carry);
      middle_negative = middle_y[VectorWidth-1];

      // A difference a - b is summed as ~(~a + b). Synthesis then keeps a carry chain for each outcome
      // ahead of the select, where it would otherwise share one behind it, on the path of the sign.
      after_up.x = sum_four(current.x, x_addend, y_half, y_addend_half, {y_low_carry, x_carry});
      after_up.y = ~sum_four(~current.y, ~y_addend, x_half, x_addend_half, {x_low_carry, !y_carry});
      after_up.z = current.z + (y_negative ? DownThenUp : UpThenUp);
      after_up.zero = current.zero;

      after_down.x =
          ~sum_four(~current.x, ~x_addend, y_half, y_addend_half, {y_low_carry, !x_carry});
      after_down.y = sum_four(current.y, y_addend, x_half, x_addend_half, {x_low_carry, y_carry});
      after_down.z = current.z + (y_negative ? DownThenDown : UpThenDown);
      after_down.zero = current.zero;

      stage_d = middle_negative ? after_down : after_up;
    end

    always_ff @(posedge clk_i) begin
      if (advance_i) begin
        stage_q[s] <= stage_d;
      end
    end
  end

  // Last stage, where the sign of Y after iteration 10 selects the rounded z of iteration 11
  // verilator lint_off UNUSEDSIGNAL
  cordic_state_t last;
  vector_t last_y;
  turn_t turn_up;
  turn_t turn_down;
  // verilator lint_on UNUSEDSIGNAL
  logic last_negative;

  always_comb begin
    last = stage_q[IterationStages-1];
    last_negative = last.y[VectorWidth-1];
    last_y = last_negative ? last.y + (last.x >>> LastShift) : last.y - (last.x >>> LastShift);
    turn_up = last.z + (last_negative ? LastDownThenUp : LastUpThenUp);
    turn_down = last.z + (last_negative ? LastDownThenDown : LastUpThenDown);
    if (last.zero) begin
      angle_d = '0;
    end else if (last_y[VectorWidth-1]) begin
      angle_d = angle_t'(turn_down[TurnWidth-1-:OutputWidth]);
    end else begin
      angle_d = angle_t'(turn_up[TurnWidth-1-:OutputWidth]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      angle_q <= angle_d;
    end
  end

  assign angle_o = angle_q;

  // Assertions
`ifndef SYNTHESIS
  // The split shifts are exact only while no sum wraps. A folded vector is at most 2^19 sqrt(2) long, and
  // each stage grows it by its two CORDIC gains plus the floor errors, so every stage keeps below 2^21. The
  // stages have no reset, so each one is checked only for what it loads from a stage within its own bound.
  localparam longint MagnitudeLimit[IterationStages] = '{
      64'd549_755_813_889,
      64'd1_374_399_466_993,
      64'd1_483_126_392_919,
      64'd1_490_383_647_557,
      64'd1_490_848_266_916,
      64'd1_490_886_470_819
  };

  longint stage_magnitude[IterationStages];
  logic [IterationStages-1:0] stage_unknown;

  always_comb begin
    for (int s = 0; s < IterationStages; s++) begin
      stage_magnitude[s] = longint'(stage_q[s].x) * longint'(stage_q[s].x) +
          longint'(stage_q[s].y) * longint'(stage_q[s].y);
      stage_unknown[s] = $isunknown(stage_q[s]);
    end
  end

  a_headroom_fold :
  assert property (@(posedge clk_i)
      advance_i |=> stage_unknown[0] || stage_magnitude[0] <= MagnitudeLimit[0]);
  for (genvar s = 1; s < IterationStages; s++) begin : g_assert
    a_headroom :
    assert property (@(posedge clk_i)
        advance_i && stage_magnitude[s-1] <= MagnitudeLimit[s-1] |=>
        stage_unknown[s] || stage_magnitude[s] <= MagnitudeLimit[s]);
  end
`endif

endmodule
