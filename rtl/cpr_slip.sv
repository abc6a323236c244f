// The slip corrector judges the derotated X and Y symbols of each pilot slot and keeps the slip quadrants of
// both polarizations. In the first cycle we work out everything that does not depend on the quadrant state
// and register it as tables indexed by that state, which hold for each pair of quadrants the common rotation,
// the margin test and the quadrants that either outcome leads to. In the second cycle the slots are judged in
// lane order, each from the state left by the one before, so the loop is only table selects. The beat's
// counts, flags, residual sums and per-lane quadrants are formed from the registered per-slot results.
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
  localparam int unsigned PowerWidth = 2 * SampleWidth;
  localparam int unsigned HalfWidth = SampleWidth;

  // With h = D / 2, g D^2 <= P is 4 g h^2 <= P. P is below 2^16, so h must stay below 2^WideRange for g = 16
  // and below 2^NarrowRange for g = 2, and the squares need only those bits.
  localparam int unsigned WideShift = 6;
  localparam int unsigned NarrowShift = 3;
  localparam int unsigned WideRange = (PowerWidth - WideShift + 1) / 2;
  localparam int unsigned NarrowRange = (PowerWidth - NarrowShift + 1) / 2;

  typedef logic signed [ScoreWidth-1:0] score_t;
  typedef logic signed [SumWidth-1:0] sum_t;
  typedef logic [ResidualWidth-1:0] residual_t;
  typedef logic [PowerWidth-1:0] power_t;
  typedef logic [HalfWidth-1:0] half_t;
  typedef logic [SampleWidth-2:0] magnitude_t;

  typedef struct packed {
    sum_t re;
    sum_t im;
  } cplx_sum_t;

  // Outcome of a common judgement from one pair of quadrants
  typedef struct packed {
    logic agree;
    logic within_margin;
    logic move;
    logic error_x;
    logic error_y;
    quadrant_t next_x;
    quadrant_t next_y;
    quadrant_t pending_x;
    quadrant_t pending_y;
  } common_view_t;

  // Relations of one pilot that do not depend on the quadrant state, indexed by the quadrants (and the
  // pending difference for a confirmation)
  typedef struct packed {
    common_view_t [Rotations-1:0][Rotations-1:0] common;
    quadrant_t [Rotations-1:0] own_x;
    quadrant_t [Rotations-1:0] own_y;
    quadrant_t [Rotations-1:0] own_next_x;
    quadrant_t [Rotations-1:0] own_next_y;
    logic [Rotations-1:0][Rotations-1:0] confirm_x;
    logic [Rotations-1:0][Rotations-1:0] confirm_y;
    residual_t [ParityPairs-1:0] residual;
  } pilot_view_t;

  typedef struct packed {
    quadrant_t x;
    quadrant_t y;
    quadrant_t pending_x;
    quadrant_t pending_y;
  } slip_state_t;

  typedef struct packed {
    quadrant_t x;
    quadrant_t y;
  } quadrant_pair_t;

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

  function automatic magnitude_t magnitude_of(sample_t v);
    return magnitude_t'(v[SampleWidth-1] ? -v : v);
  endfunction

  // Half of |u| + |v| - |u + v|, that is min(|u|, |v|) for opposite signs and 0 otherwise. A zero term
  // gives 0 either way, so the sign bit of a negated zero does not matter.
  function automatic magnitude_t overlap(logic negative_u, magnitude_t u, logic negative_v,
                                         magnitude_t v);
    if (negative_u == negative_v) begin
      return '0;
    end
    return u < v ? u : v;
  endfunction

  // 2^shift h^2 <= P for h below 2^range
  function automatic logic fits(half_t half, power_t power, int unsigned shift, int unsigned range);
    logic [PowerWidth+HalfWidth-1:0] square;
    half_t low;
    if ((half >> range) != '0) begin
      return 1'b0;
    end
    low = half & ((half_t'(1) << range) - 1);
    square = (PowerWidth + HalfWidth)'(low) * (PowerWidth + HalfWidth)'(low);
    return (square << shift) <= (PowerWidth + HalfWidth)'(power);
  endfunction

  function automatic logic [1:0] count_ones(logic [Slots-1:0] flags);
    logic [1:0] count;
    count = '0;
    for (int unsigned s = 0; s < Slots; s++) begin
      count += 2'(flags[s]);
    end
    return count;
  endfunction

  pilot_view_t [Slots-1:0] view_d;
  pilot_view_t [Slots-1:0] view_q;
  logic [Slots-1:0][Lanes-1:0] reach_d;
  logic [Slots-1:0][Lanes-1:0] reach_q;
  logic [Slots-1:0] slot_valid_q;
  logic valid_q;

  slip_state_t state_q;
  slip_state_t state_d;
  slip_state_t [Slots-1:0] state_before;
  slip_state_t [Slots-1:0] state_after;
  logic [Slots-1:0] slot_slip;
  logic [Slots-1:0] slot_error_x;
  logic [Slots-1:0] slot_error_y;
  logic [Slots-1:0] slot_judged;
  logic [Slots-1:0][1:0] parity_d;

  quadrant_pair_t start_q;
  quadrant_pair_t [Slots-1:0] after_q;
  logic [Slots-1:0][Lanes-1:0] reach_out_q;
  logic [Slots-1:0] slip_q;
  logic [Slots-1:0] error_x_q;
  logic [Slots-1:0] error_y_q;
  logic [Slots-1:0] judged_q;
  logic [Slots-1:0][1:0] parity_q;
  residual_t [Slots-1:0][ParityPairs-1:0] candidate_q;

  // Cycle 1, view of each pilot
  // We work on the pilots as received and apply the table values only as an index, because a quarter turn
  // of a pilot just moves its relations to another rotation. With a0 = x (-j)^(p_X) and b0 = y (-j)^(p_Y),
  // a0 (-j)^q is x (-j)^(q + p_X), and a0 (-j)^(q_X) + b0 (-j)^(q_Y) is
  // (x + y (-j)^(q_Y - q_X + p_Y - p_X)) (-j)^(q_X + p_X).
  for (genvar s = 0; s < Slots; s++) begin : g_view
    cplx_sum_t pilot_x;
    cplx_sum_t pilot_y;
    quadrant_t value_x;
    quadrant_t value_y;
    quadrant_t value_offset;
    power_t power;
    cplx_sum_t [1:0] pilot_pair;
    score_t [1:0] magnitude;
    score_t [1:0] re_im;
    residual_t [1:0] skew_square;
    residual_t [1:0] diagonal_square;
    residual_t [1:0] raw_skew;
    residual_t [1:0] raw_diagonal;
    magnitude_t [1:0] size_x;
    magnitude_t [1:0] size_y;
    half_t [Rotations-1:0] half;
    logic [Rotations-1:0] wide;
    logic [Rotations-1:0] narrow;
    cplx_sum_t [Rotations-1:0] sum;
    quadrant_t [Rotations-1:0] turn_x;
    quadrant_t [Rotations-1:0] turn_y;
    quadrant_t [Rotations-1:0][Rotations-1:0] turn_sum;

    assign pilot_x = widen(pilot_x_i[s]);
    assign pilot_y = widen(pilot_y_i[s]);
    assign pilot_pair = {pilot_y, pilot_x};
    assign value_x = slot_i[s].value_x;
    assign value_y = slot_i[s].value_y;
    assign value_offset = value_x - value_y;

    // Power and residual terms
    for (genvar p = 0; p < 2; p++) begin : g_magnitude
      assign magnitude[p] = score_t'(pilot_pair[p].re) * score_t'(pilot_pair[p].re) +
          score_t'(pilot_pair[p].im) * score_t'(pilot_pair[p].im);
      assign re_im[p] = score_t'(pilot_pair[p].re) * score_t'(pilot_pair[p].im);
    end

    assign power = power_t'(magnitude[0] + magnitude[1]);

    // Residual squares (vi - vr)^2 and (vr + vi)^2 of a0 and b0
    // A quarter turn swaps the two and a half turn keeps them, so an odd table value swaps them, and the
    // parities of the new quadrants ({X odd, Y odd}) pick one of four sums. The denominator sum of a parity
    // pair is the numerator sum of its complement.
    for (genvar p = 0; p < 2; p++) begin : g_square
      assign raw_skew[p] = residual_t'(magnitude[p] - (re_im[p] <<< 1));
      assign raw_diagonal[p] = residual_t'(magnitude[p] + (re_im[p] <<< 1));
    end

    assign skew_square[0] = value_x[0] ? raw_diagonal[0] : raw_skew[0];
    assign diagonal_square[0] = value_x[0] ? raw_skew[0] : raw_diagonal[0];
    assign skew_square[1] = value_y[0] ? raw_diagonal[1] : raw_skew[1];
    assign diagonal_square[1] = value_y[0] ? raw_skew[1] : raw_diagonal[1];

    assign view_d[s].residual[0] = skew_square[0] + skew_square[1];
    assign view_d[s].residual[1] = skew_square[0] + diagonal_square[1];
    assign view_d[s].residual[2] = diagonal_square[0] + skew_square[1];
    assign view_d[s].residual[3] = diagonal_square[0] + diagonal_square[1];

    // Margin D / 2 of x and y (-j)^f
    // The terms of y (-j)^f are those of y, swapped for odd f, with the signs the rotation gives.
    assign size_x = {magnitude_of(pilot_x_i[s].im), magnitude_of(pilot_x_i[s].re)};
    assign size_y = {magnitude_of(pilot_y_i[s].im), magnitude_of(pilot_y_i[s].re)};

    for (genvar f = 0; f < Rotations; f++) begin : g_margin
      logic [1:0] negative_y;
      magnitude_t [1:0] size_turned;
      magnitude_t overlap_re;
      magnitude_t overlap_im;

      case (f)
        0: begin : g_none
          assign negative_y  = {pilot_y_i[s].im[SampleWidth-1], pilot_y_i[s].re[SampleWidth-1]};
          assign size_turned = size_y;
        end
        1: begin : g_quarter
          assign negative_y  = {!pilot_y_i[s].re[SampleWidth-1], pilot_y_i[s].im[SampleWidth-1]};
          assign size_turned = {size_y[0], size_y[1]};
        end
        2: begin : g_half
          assign negative_y  = {!pilot_y_i[s].im[SampleWidth-1], !pilot_y_i[s].re[SampleWidth-1]};
          assign size_turned = size_y;
        end
        default:
        begin : g_three_quarters
          assign negative_y  = {pilot_y_i[s].re[SampleWidth-1], !pilot_y_i[s].im[SampleWidth-1]};
          assign size_turned = {size_y[0], size_y[1]};
        end
      endcase

      assign overlap_re = overlap(
          pilot_x_i[s].re[SampleWidth-1], size_x[0], negative_y[0], size_turned[0]
      );
      assign overlap_im = overlap(
          pilot_x_i[s].im[SampleWidth-1], size_x[1], negative_y[1], size_turned[1]
      );
      assign half[f] = half_t'(overlap_re) + half_t'(overlap_im);
      assign wide[f] = fits(half[f], power, WideShift, WideRange);
      assign narrow[f] = fits(half[f], power, NarrowShift, NarrowRange);
    end

    // Quadrants of x, y and x + y (-j)^f under every rotation
    for (genvar n = 0; n < Rotations; n++) begin : g_turn
      assign turn_x[n] = quadrant(rotate(pilot_x, quadrant_t'(n)));
      assign turn_y[n] = quadrant(rotate(pilot_y, quadrant_t'(n)));
      assign sum[n] = '{
              re: pilot_x.re + rotate(pilot_y, quadrant_t'(n)).re,
              im: pilot_x.im + rotate(pilot_y, quadrant_t'(n)).im
          };
      for (genvar r = 0; r < Rotations; r++) begin : g_turn_sum
        assign turn_sum[n][r] = quadrant(rotate(sum[n], quadrant_t'(r)));
      end
    end

    // Own rotations and confirmations, indexed by the quadrant and the pending difference
    for (genvar q = 0; q < Rotations; q++) begin : g_own
      assign view_d[s].own_x[q] = turn_x[quadrant_t'(q)+value_x];
      assign view_d[s].own_y[q] = turn_y[quadrant_t'(q)+value_y];
      assign view_d[s].own_next_x[q] = quadrant_t'(q) + view_d[s].own_x[q];
      assign view_d[s].own_next_y[q] = quadrant_t'(q) + view_d[s].own_y[q];
      for (genvar d = 0; d < Rotations; d++) begin : g_confirm
        assign view_d[s].confirm_x[q][d] = d != 0 && view_d[s].own_x[q] == quadrant_t'(d);
        assign view_d[s].confirm_y[q][d] = d != 0 && view_d[s].own_y[q] == quadrant_t'(d);
      end
    end

    // Outcome of a common judgement, indexed by q_X and q_Y
    for (genvar qx = 0; qx < Rotations; qx++) begin : g_common_x
      for (genvar qy = 0; qy < Rotations; qy++) begin : g_common_y
        quadrant_t relative;
        quadrant_t common;
        quadrant_t own_x;
        quadrant_t own_y;

        assign relative = quadrant_t'(qy - qx) - value_offset;
        assign common = turn_sum[relative][quadrant_t'(qx)+value_x];
        assign own_x = view_d[s].own_x[qx];
        assign own_y = view_d[s].own_y[qy];

        assign view_d[s].common[qx][qy] = '{
                agree: own_x == own_y,
                within_margin: (own_x == '0 || own_y == '0) ? wide[relative] : narrow[relative],
                move: common != '0,
                error_x: own_x != common,
                error_y: own_y != common,
                next_x: quadrant_t'(qx) + common,
                next_y: quadrant_t'(qy) + common,
                pending_x: turn_x[quadrant_t'(qx)+common+value_x],
                pending_y: turn_y[quadrant_t'(qy)+common+value_y]
            };
      end
    end

    // Lanes from the pilot on, where its quadrants are in force
    for (genvar k = 0; k < Lanes; k++) begin : g_reach
      assign reach_d[s][k] = slot_i[s].valid && (slot_i[s].lane <= lane_t'(k));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      slot_valid_q <= '0;
      reach_q <= '0;
    end else if (advance_i) begin
      valid_q <= valid_i;
      for (int unsigned s = 0; s < Slots; s++) begin
        slot_valid_q[s] <= slot_i[s].valid;
      end
      reach_q <= reach_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      view_q <= view_d;
    end
  end

  // Cycle 2, judgement in lane order
  always_comb begin
    slip_state_t state;
    state = state_q;
    slot_slip = '0;
    slot_error_x = '0;
    slot_error_y = '0;
    slot_judged = '0;
    for (int unsigned s = 0; s < Slots; s++) begin
      common_view_t common;
      quadrant_t own_x;
      quadrant_t own_y;
      logic confirm_x;
      logic confirm_y;

      state_before[s] = state;
      common = view_q[s].common[state.x][state.y];
      own_x = view_q[s].own_x[state.x];
      own_y = view_q[s].own_y[state.y];
      confirm_x = view_q[s].confirm_x[state.x][state.pending_x];
      confirm_y = view_q[s].confirm_y[state.y][state.pending_y];

      if (valid_q && slot_valid_q[s]) begin
        slot_judged[s] = 1'b1;
        if (common.agree || (!confirm_x && !confirm_y && common.within_margin)) begin
          slot_slip[s] = common.move;
          slot_error_x[s] = common.error_x;
          slot_error_y[s] = common.error_y;
          state = '{
              x: common.next_x,
              y: common.next_y,
              pending_x: common.pending_x,
              pending_y: common.pending_y
          };
        end else begin
          slot_slip[s] = confirm_x || confirm_y;
          slot_error_x[s] = own_x != '0;
          slot_error_y[s] = own_y != '0;
          if (confirm_x) begin
            state.x = view_q[s].own_next_x[state.x];
            state.pending_x = '0;
          end else begin
            state.pending_x = own_x;
          end
          if (confirm_y) begin
            state.y = view_q[s].own_next_y[state.y];
            state.pending_y = '0;
          end else begin
            state.pending_y = own_y;
          end
        end
      end
      state_after[s] = state;
      parity_d[s] = {state.x[0], state.y[0]};
    end
    state_d = state;
  end

  // Quadrant state
  // A restart beat clears it as the beat enters cycle 2, to keep the restart select off the loop.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '0;
    end else if (advance_i) begin
      if (restart_i) begin
        state_q <= '0;
      end else if (valid_q) begin
        state_q <= state_d;
      end
    end
  end

  // Per-slot results
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= '0;
      after_q <= '0;
      reach_out_q <= '0;
      slip_q <= '0;
      error_x_q <= '0;
      error_y_q <= '0;
      judged_q <= '0;
      parity_q <= '0;
    end else if (advance_i) begin
      start_q <= '{x: state_q.x, y: state_q.y};
      for (int unsigned s = 0; s < Slots; s++) begin
        after_q[s] <= '{x: state_after[s].x, y: state_after[s].y};
      end
      reach_out_q <= reach_q;
      slip_q <= slot_slip;
      error_x_q <= slot_error_x;
      error_y_q <= slot_error_y;
      judged_q <= slot_judged;
      parity_q <= parity_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      for (int unsigned s = 0; s < Slots; s++) begin
        candidate_q[s] <= view_q[s].residual;
      end
    end
  end

  // Beat results
  // These are formed after the per-slot register, to keep them and their fan-out off the judgement loop.
  // Their readers, the monitors and the input registers of the final derotation, have the rest of the cycle.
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

  assign judged_pilots_o = count_ones(judged_q);
  assign slip_pilots_o = count_ones(slip_q);
  assign pilot_errors_o = 3'(count_ones(error_x_q)) + 3'(count_ones(error_y_q));
  assign slip_o = |slip_q;
  assign pilot_error_x_o = |error_x_q;
  assign pilot_error_y_o = |error_y_q;

  // Quadrants in force per lane
  always_comb begin
    for (int unsigned k = 0; k < Lanes; k++) begin
      quadrant_x_o[k] = start_q.x;
      quadrant_y_o[k] = start_q.y;
      for (int unsigned s = 0; s < Slots; s++) begin
        if (reach_out_q[s][k]) begin
          quadrant_x_o[k] = after_q[s].x;
          quadrant_y_o[k] = after_q[s].y;
        end
      end
    end
  end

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
        !(valid_q && slot_valid_q[s]) |-> state_after[s] == state_before[s]);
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
      advance_i && !restart_i && !(valid_q && slot_valid_q[0]) |=> $stable(
      state_q
  ));

  a_restart_clears_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) advance_i && restart_i |=> state_q == '0);

  a_counts_fit :
  assert property (@(posedge clk_i) Slots <= 3);

  // At a lane that is not a pilot the quadrant equals that of the lane before
  for (genvar k = 1; k < Lanes; k++) begin : g_lane_assert
    logic pilot_here;

    always_comb begin
      pilot_here = 1'b0;
      for (int unsigned s = 0; s < Slots; s++) begin
        pilot_here |= reach_out_q[s][k] && !reach_out_q[s][k-1];
      end
    end

    a_change_only_at_pilot_lane :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !pilot_here |-> quadrant_x_o[k] == quadrant_x_o[k-1] && quadrant_y_o[k] == quadrant_y_o[k-1]);
  end
`endif

endmodule
