// Pipelined vectoring CORDIC for the arg of one estimate
//
// The first stage folds the vector into the right half-plane, and six more stages run two iterations
// each. Only the angle is kept, so the last iteration updates z alone, with the rounding constant folded
// into the same add. A zero vector has no arg and gives 0.
module cpr_cordic
  import cpr_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            advance_i,
    input  cplx_estimate_t                  estimate_i,
    output logic signed    [AngleWidth-1:0] angle_o
);

  localparam int unsigned Iterations = 12;
  localparam int unsigned IterationsPerStage = 2;
  localparam int unsigned IterationStages = Iterations / IterationsPerStage;
  localparam int unsigned VectorWidth = 22;
  localparam int unsigned TurnWidth = 16;
  localparam int unsigned RoundShift = TurnWidth - AngleWidth;

  typedef logic signed [VectorWidth-1:0] vector_t;
  typedef logic [TurnWidth-1:0] turn_t;
  typedef logic signed [AngleWidth-1:0] angle_t;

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
  localparam turn_t RoundHalf = turn_t'(1) << (RoundShift - 1);
  localparam turn_t LastUp = Arctan[Iterations-1] + RoundHalf;
  localparam turn_t LastDown = RoundHalf - Arctan[Iterations-1];

  function automatic cordic_state_t iterate(cordic_state_t state, int unsigned shift);
    cordic_state_t next;
    vector_t x_shifted;
    vector_t y_shifted;
    x_shifted = state.x >>> shift;
    y_shifted = state.y >>> shift;
    next = state;
    if (!state.y[VectorWidth-1]) begin
      next.x = state.x + y_shifted;
      next.y = state.y - x_shifted;
      next.z = state.z + Arctan[shift];
    end else begin
      next.x = state.x - y_shifted;
      next.y = state.y + x_shifted;
      next.z = state.z - Arctan[shift];
    end
    return next;
  endfunction

  cordic_state_t start;
  cordic_state_t stage_q[IterationStages];
  // verilator lint_off UNUSEDSIGNAL
  turn_t turn_final;
  // verilator lint_on UNUSEDSIGNAL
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
    localparam int unsigned First = IterationsPerStage * s - IterationsPerStage;

    cordic_state_t stage_d;

    always_comb begin
      stage_d = stage_q[s-1];
      for (int unsigned k = 0; k < IterationsPerStage; k++) begin
        stage_d = iterate(stage_d, First + k);
      end
    end

    always_ff @(posedge clk_i) begin
      if (advance_i) begin
        stage_q[s] <= stage_d;
      end
    end
  end

  // Last stage: one full iteration, then z alone with the rounding constant
  always_comb begin
    // verilator lint_off UNUSEDSIGNAL
    cordic_state_t last;
    // verilator lint_on UNUSEDSIGNAL
    last = iterate(stage_q[IterationStages-1], Iterations - 2);
    turn_final = last.z + (last.y[VectorWidth-1] ? LastDown : LastUp);
    angle_d = last.zero ? angle_t'(0) : angle_t'(turn_final[TurnWidth-1-:AngleWidth]);
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      angle_q <= angle_d;
    end
  end

  assign angle_o = angle_q;

endmodule
