// Pilot judgement and per-polarization slip quadrants
//
// Each pilot slot brings the derotated X and Y pilot symbols of its lane. Everything that does not depend on
// the quadrant state is worked out first: the agreement test for each of the four relative rotations, and
// the quadrant of each pilot vector and of their sum under every rotation. The slots are then judged in
// lane order in one cycle, each seeing the state left by the one before, so the loop is only selects and
// two-bit adds. The quadrants in force are handed out per lane, with the beat's pilot counts and residual
// sums for the monitors. A restart beat is judged from a cleared state.
module cpr_slip
  import cpr_pkg::*;
#(
    parameter int unsigned Lanes = 48,
    parameter int unsigned Slots = pilot_slots(Lanes)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            advance_i,
    input  logic                            valid_i,
    input  logic                            restart_i,
    input  pilot_slot_t [        Slots-1:0] slot_i,
    input  cplx8_t      [        Slots-1:0] pilot_x_i,
    input  cplx8_t      [        Slots-1:0] pilot_y_i,
    output quadrant_t   [        Lanes-1:0] quadrant_x_o,
    output quadrant_t   [        Lanes-1:0] quadrant_y_o,
    output logic                            slip_o,
    output logic                            pilot_error_x_o,
    output logic                            pilot_error_y_o,
    output logic        [              1:0] judged_pilots_o,
    output logic        [              1:0] slip_pilots_o,
    output logic        [              2:0] pilot_errors_o,
    output logic        [ResidualWidth-1:0] residual_num_o,
    output logic        [ResidualWidth-1:0] residual_den_o
);

  localparam int unsigned Rotations = 4;
  localparam int unsigned ProductWidth = 2 * SampleWidth;
  localparam int unsigned ScoreWidth = ProductWidth + 6;
  localparam int unsigned SumWidth = SampleWidth + 1;
  localparam int unsigned ParityPairs = 4;

  typedef logic signed [ScoreWidth-1:0] score_t;
  typedef logic signed [SumWidth-1:0] sum_t;
  typedef logic [ResidualWidth-1:0] residual_t;

  typedef struct packed {
    sum_t re;
    sum_t im;
  } cplx_sum_t;

  // Relations of one pilot that do not depend on the quadrant state
  typedef struct packed {
    logic [Rotations-1:0] agree;
    quadrant_t [Rotations-1:0] rotation_x;
    quadrant_t [Rotations-1:0] rotation_y;
    quadrant_t [Rotations-1:0][Rotations-1:0] rotation_sum;
    residual_t [ParityPairs-1:0] residual;
  } pilot_view_t;

  typedef struct packed {
    quadrant_t x;
    quadrant_t y;
    quadrant_t pending_x;
    quadrant_t pending_y;
  } slip_state_t;

  // v (-j)^n by swap and negate
  function automatic cplx_sum_t rotate(cplx_sum_t v, quadrant_t n);
    cplx_sum_t r;
    case (n)
      2'd0: r = v;
      2'd1: r = '{re: v.im, im: -v.re};
      2'd2: r = '{re: -v.re, im: -v.im};
      default: r = '{re: -v.im, im: v.re};
    endcase
    return r;
  endfunction

  function automatic quadrant_t quadrant(cplx_sum_t v);
    case ({
      v.im[SumWidth-1], v.re[SumWidth-1]
    })
      2'b00:   return 2'd0;
      2'b01:   return 2'd1;
      2'b11:   return 2'd2;
      default: return 2'd3;
    endcase
  endfunction

  function automatic cplx_sum_t widen(cplx8_t v);
    return '{re: sum_t'(v.re), im: sum_t'(v.im)};
  endfunction

  pilot_view_t [Slots-1:0] view;
  slip_state_t state_q;
  slip_state_t state_start;
  slip_state_t state_d;
  slip_state_t [Slots-1:0] state_before;
  slip_state_t [Slots-1:0] state_after;
  logic [Slots-1:0] slot_slip;
  logic [Slots-1:0] slot_error_x;
  logic [Slots-1:0] slot_error_y;
  logic [Slots-1:0] slot_judged;
  logic [1:0] judged_pilots_d;
  logic [1:0] slip_pilots_d;
  logic [2:0] pilot_errors_d;
  logic [Slots-1:0][1:0] parity_d;
  quadrant_t [Lanes-1:0] quadrant_x_d;
  quadrant_t [Lanes-1:0] quadrant_y_d;
  quadrant_t [Lanes-1:0] quadrant_x_q;
  quadrant_t [Lanes-1:0] quadrant_y_q;
  logic slip_q;
  logic pilot_error_x_q;
  logic pilot_error_y_q;
  logic [1:0] judged_pilots_q;
  logic [1:0] slip_pilots_q;
  logic [2:0] pilot_errors_q;
  logic [Slots-1:0] judged_q;
  logic [Slots-1:0][1:0] parity_q;
  residual_t [Slots-1:0][ParityPairs-1:0] candidate_q;

  // Per-pilot precomputation
  for (genvar s = 0; s < Slots; s++) begin : g_view
    cplx_sum_t pilot_a;
    cplx_sum_t pilot_b;
    score_t dot;
    score_t skew;
    score_t power;
    score_t threshold;
    score_t [Rotations-1:0] relative;
    cplx_sum_t [1:0] pilot_pair;
    score_t [1:0] magnitude;
    score_t [1:0] re_im;
    residual_t [1:0] skew_square;
    residual_t [1:0] diagonal_square;

    // Table values removed
    assign pilot_a = rotate(widen(pilot_x_i[s]), slot_i[s].value_x);
    assign pilot_b = rotate(widen(pilot_y_i[s]), slot_i[s].value_y);
    assign pilot_pair = {pilot_b, pilot_a};

    // a0 conj(b0) and the power, both independent of the quadrants
    for (genvar p = 0; p < 2; p++) begin : g_magnitude
      assign magnitude[p] = score_t'(pilot_pair[p].re) * score_t'(pilot_pair[p].re) +
          score_t'(pilot_pair[p].im) * score_t'(pilot_pair[p].im);
      assign re_im[p] = score_t'(pilot_pair[p].re) * score_t'(pilot_pair[p].im);
    end

    assign dot = score_t'(pilot_a.re) * score_t'(pilot_b.re) +
        score_t'(pilot_a.im) * score_t'(pilot_b.im);
    assign skew = score_t'(pilot_a.im) * score_t'(pilot_b.re) -
        score_t'(pilot_a.re) * score_t'(pilot_b.im);
    assign power = magnitude[0] + magnitude[1];
    assign threshold = (power <<< 1) + power;

    // Dot product of a and b for q_X - q_Y = 0, 1, 2, 3
    assign relative[0] = dot;
    assign relative[1] = skew;
    assign relative[2] = -dot;
    assign relative[3] = -skew;

    for (genvar e = 0; e < Rotations; e++) begin : g_agree
      assign view[s].agree[e] = (relative[e] <<< 4) >= threshold;
    end

    // Residual terms (vi - vr)^2 and (vr + vi)^2 of a0 and b0, from the magnitude and vr vi. A quarter
    // turn swaps the two and a half turn keeps them, so the corrected vectors only pick one of four sums by
    // the parities of the new quadrants, indexed {X odd, Y odd}. The den sum of a parity pair is the num sum
    // of its complement.
    for (genvar p = 0; p < 2; p++) begin : g_square
      assign skew_square[p] = residual_t'(magnitude[p] - (re_im[p] <<< 1));
      assign diagonal_square[p] = residual_t'(magnitude[p] + (re_im[p] <<< 1));
    end

    assign view[s].residual[0] = skew_square[0] + skew_square[1];
    assign view[s].residual[1] = skew_square[0] + diagonal_square[1];
    assign view[s].residual[2] = diagonal_square[0] + skew_square[1];
    assign view[s].residual[3] = diagonal_square[0] + diagonal_square[1];

    // Quadrants of a, b and a + b under every rotation
    for (genvar q = 0; q < Rotations; q++) begin : g_rotation
      cplx_sum_t sum;

      assign view[s].rotation_x[q] = quadrant(rotate(pilot_a, quadrant_t'(q)));
      assign view[s].rotation_y[q] = quadrant(rotate(pilot_b, quadrant_t'(q)));

      // sum = a0 + b0 (-j)^q, indexed by q_Y - q_X
      assign sum = '{
              re: pilot_a.re + rotate(pilot_b, quadrant_t'(q)).re,
              im: pilot_a.im + rotate(pilot_b, quadrant_t'(q)).im
          };

      for (genvar r = 0; r < Rotations; r++) begin : g_sum
        assign view[s].rotation_sum[q][r] = quadrant(rotate(sum, quadrant_t'(r)));
      end
    end
  end

  // Restart clears the state ahead of the beat
  assign state_start = restart_i ? '0 : state_q;

  // Judgement in lane order
  always_comb begin
    slip_state_t state;
    state = state_start;
    slot_slip = '0;
    slot_error_x = '0;
    slot_error_y = '0;
    slot_judged = '0;
    for (int unsigned s = 0; s < Slots; s++) begin
      quadrant_t x_to_y;
      quadrant_t y_to_x;
      logic agree;
      quadrant_t own_x;
      quadrant_t own_y;
      quadrant_t common;

      state_before[s] = state;
      x_to_y = state.y - state.x;
      y_to_x = state.x - state.y;
      agree = view[s].agree[y_to_x];
      own_x = view[s].rotation_x[state.x];
      own_y = view[s].rotation_y[state.y];
      common = view[s].rotation_sum[x_to_y][state.x];

      if (valid_i && slot_i[s].valid) begin
        slot_judged[s] = 1'b1;
        if (agree) begin
          slot_slip[s] = common != '0;
          slot_error_x[s] = own_x != common;
          slot_error_y[s] = own_y != common;
          state.x = state.x + common;
          state.y = state.y + common;
          state.pending_x = '0;
          state.pending_y = '0;
        end else begin
          slot_error_x[s] = own_x != '0;
          slot_error_y[s] = own_y != '0;
          if (own_x != '0 && own_x == state.pending_x) begin
            slot_slip[s] = 1'b1;
            state.x = state.x + own_x;
            state.pending_x = '0;
          end else begin
            state.pending_x = own_x;
          end
          if (own_y != '0 && own_y == state.pending_y) begin
            slot_slip[s] = 1'b1;
            state.y = state.y + own_y;
            state.pending_y = '0;
          end else begin
            state.pending_y = own_y;
          end
        end
      end
      state_after[s] = state;
    end
    state_d = state;
  end

  // Counts and residual sums of the beat
  always_comb begin
    judged_pilots_d = '0;
    slip_pilots_d   = '0;
    pilot_errors_d  = '0;
    for (int unsigned s = 0; s < Slots; s++) begin
      parity_d[s] = {state_after[s].x[0], state_after[s].y[0]};
      judged_pilots_d += 2'(slot_judged[s]);
      slip_pilots_d += 2'(slot_slip[s]);
      pilot_errors_d += 3'(slot_error_x[s]) + 3'(slot_error_y[s]);
    end
  end

  // The residual sums are selected and added after the output register, to keep them off the judgement
  // loop. Their only reader is the monitor block, which has the rest of that cycle.
  always_comb begin
    residual_num_o = '0;
    residual_den_o = '0;
    for (int unsigned s = 0; s < Slots; s++) begin
      if (judged_q[s]) begin
        residual_num_o += candidate_q[s][parity_q[s]];
        residual_den_o += candidate_q[s][~parity_q[s]];
      end
    end
  end

  // Quadrants in force per lane
  always_comb begin
    for (int unsigned k = 0; k < Lanes; k++) begin
      quadrant_x_d[k] = state_start.x;
      quadrant_y_d[k] = state_start.y;
      for (int unsigned s = 0; s < Slots; s++) begin
        if (slot_i[s].valid && (slot_i[s].lane <= lane_t'(k))) begin
          quadrant_x_d[k] = state_after[s].x;
          quadrant_y_d[k] = state_after[s].y;
        end
      end
    end
  end

  // Quadrant state, which moves only on beats
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '0;
    end else if (advance_i && (valid_i || restart_i)) begin
      state_q <= state_d;
    end
  end

  // Outputs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quadrant_x_q <= '0;
      quadrant_y_q <= '0;
      slip_q <= 1'b0;
      pilot_error_x_q <= 1'b0;
      pilot_error_y_q <= 1'b0;
      judged_pilots_q <= '0;
      slip_pilots_q <= '0;
      pilot_errors_q <= '0;
      judged_q <= '0;
      parity_q <= '0;
    end else if (advance_i) begin
      quadrant_x_q <= quadrant_x_d;
      quadrant_y_q <= quadrant_y_d;
      slip_q <= |slot_slip;
      pilot_error_x_q <= |slot_error_x;
      pilot_error_y_q <= |slot_error_y;
      judged_pilots_q <= judged_pilots_d;
      slip_pilots_q <= slip_pilots_d;
      pilot_errors_q <= pilot_errors_d;
      judged_q <= slot_judged;
      parity_q <= parity_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      for (int unsigned s = 0; s < Slots; s++) begin
        candidate_q[s] <= view[s].residual;
      end
    end
  end

  assign quadrant_x_o = quadrant_x_q;
  assign quadrant_y_o = quadrant_y_q;
  assign slip_o = slip_q;
  assign pilot_error_x_o = pilot_error_x_q;
  assign pilot_error_y_o = pilot_error_y_q;
  assign judged_pilots_o = judged_pilots_q;
  assign slip_pilots_o = slip_pilots_q;
  assign pilot_errors_o = pilot_errors_q;

  // Assertions
`ifndef SYNTHESIS
  for (genvar s = 0; s < Slots; s++) begin : g_slot_assert
    a_pilot_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        advance_i && valid_i && slot_i[s].valid |->
        pilot_x_i[s].re != -128 && pilot_x_i[s].im != -128 &&
        pilot_y_i[s].re != -128 && pilot_y_i[s].im != -128);
    a_idle_slot_keeps_state :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(valid_i && slot_i[s].valid) |-> state_after[s] == state_before[s]);
    a_change_is_a_slip :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        state_after[s].x != state_before[s].x || state_after[s].y != state_before[s].y |->
        slot_slip[s]);
    if (s > 0) begin : g_order
      a_slots_in_lane_order :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          advance_i && valid_i && slot_i[s].valid |->
          slot_i[s-1].valid && slot_i[s].lane > slot_i[s-1].lane);
    end
  end

  a_quadrants_move_only_at_pilots :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      advance_i && !restart_i && !(valid_i && slot_i[0].valid) |=> $stable(
      state_q
  ));

  a_restart_clears_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      advance_i && restart_i && !(valid_i && slot_i[0].valid) |=> state_q == '0);

  a_counts_fit :
  assert property (@(posedge clk_i) Slots <= 3);

  // At a lane that is not a pilot the quadrant equals that of the lane before
  for (genvar k = 1; k < Lanes; k++) begin : g_lane_assert
    logic pilot_here;

    always_comb begin
      pilot_here = 1'b0;
      for (int unsigned s = 0; s < Slots; s++) begin
        pilot_here |= slot_i[s].valid && slot_i[s].lane == lane_t'(k);
      end
    end

    a_change_only_at_pilot_lane :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        advance_i && valid_i && !pilot_here |->
        quadrant_x_d[k] == quadrant_x_d[k-1] && quadrant_y_d[k] == quadrant_y_d[k-1]);
  end
`endif

endmodule
