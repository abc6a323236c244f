// Pilot judgement with free inputs, for the proof that quadrants move only at pilots
module cpr_slip_fv
  import cpr_pkg::*;
#(
    parameter int unsigned Lanes = 12,
    parameter int unsigned Slots = pilot_slots(Lanes)
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    advance_i,
    input  logic                    valid_i,
    input  pilot_slot_t [Slots-1:0] slot_i,
    input  cplx8_t      [Slots-1:0] pilot_x_i,
    input  cplx8_t      [Slots-1:0] pilot_y_i,
    output logic                    slip_o
);

  quadrant_t [Lanes-1:0] quadrant_x;
  quadrant_t [Lanes-1:0] quadrant_y;
  quadrant_t [Lanes-1:0] quadrant_x_q;
  quadrant_t [Lanes-1:0] quadrant_y_q;

  logic [Lanes-1:0] pilot_lane;
  logic [Lanes-1:0] pilot_lane_view_q;
  logic [Lanes-1:0] pilot_lane_q;
  logic fresh_q;
  logic beat_view_q;
  logic beat_q;
  quadrant_t last_x_q;
  quadrant_t last_y_q;

  logic [Lanes-1:0] moved_x;
  logic [Lanes-1:0] moved_y;
  logic contract_ok;

  cpr_slip #(
      .Lanes(Lanes),
      .Slots(Slots)
  ) u_slip (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .advance_i(advance_i),
      .valid_i(valid_i),
      .restart_i(1'b0),
      .slot_i(slot_i),
      .pilot_x_i(pilot_x_i),
      .pilot_y_i(pilot_y_i),
      .quadrant_x_o(quadrant_x),
      .quadrant_y_o(quadrant_y),
      .slip_o(slip_o),
      .pilot_error_x_o(),
      .pilot_error_y_o(),
      .judged_pilots_o(),
      .slip_pilots_o(),
      .pilot_errors_o(),
      .residual_num_o(),
      .residual_den_o()
  );

  // Slot order that the ingress guarantees
  always_comb begin
    contract_ok = 1'b1;
    for (int s = 0; s < Slots; s++) begin
      if (slot_i[s].valid) begin
        contract_ok &= 32'(slot_i[s].lane) < Lanes;
        if (s > 0) begin
          contract_ok &= slot_i[s-1].valid && slot_i[s-1].lane < slot_i[s].lane;
        end
      end
    end
  end

  // Pilot lanes of the beat being judged
  always_comb begin
    pilot_lane = '0;
    for (int s = 0; s < Slots; s++) begin
      for (int k = 0; k < Lanes; k++) begin
        if (valid_i && slot_i[s].valid && 32'(slot_i[s].lane) == k) begin
          pilot_lane[k] = 1'b1;
        end
      end
    end
  end

  // Beat on the outputs, two beats after the inputs, and the quadrants that ended the beat before
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= 1'b0;
      beat_view_q <= 1'b0;
      beat_q <= 1'b0;
      pilot_lane_view_q <= '0;
      pilot_lane_q <= '0;
      last_x_q <= '0;
      last_y_q <= '0;
    end else begin
      fresh_q <= advance_i;
      if (advance_i) begin
        beat_view_q <= valid_i;
        beat_q <= beat_view_q;
        pilot_lane_view_q <= pilot_lane;
        pilot_lane_q <= pilot_lane_view_q;
      end
      if (fresh_q && beat_q) begin
        last_x_q <= quadrant_x[Lanes-1];
        last_y_q <= quadrant_y[Lanes-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    quadrant_x_q <= quadrant_x;
    quadrant_y_q <= quadrant_y;
  end

  // Moves in stream order, from lane 0 to the last lane and on into the next beat. Every move must sit at
  // a lane with a valid pilot slot, and a lane holds at most one slot, so a quadrant moves at most once
  // per pilot.
  always_comb begin
    for (int k = 0; k < Lanes; k++) begin
      moved_x[k] = quadrant_x[k] != (k == 0 ? last_x_q : quadrant_x[k-1]);
      moved_y[k] = quadrant_y[k] != (k == 0 ? last_y_q : quadrant_y[k-1]);
    end
  end

  // Properties for the prover, in the one-expression form it takes
`ifdef FORMAL
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
    assume (contract_ok);
  end

  always_comb begin
    if (rst_ni) begin
      p_move_at_pilot_x : assert (!fresh_q || (moved_x & ~pilot_lane_q) == '0);
      p_move_at_pilot_y : assert (!fresh_q || (moved_y & ~pilot_lane_q) == '0);
      p_slip_flags_move : assert (!fresh_q || slip_o == |{moved_x, moved_y});
      c_two_moves_x : cover (fresh_q && $countones(moved_x) >= 2);
      c_common_move : cover (fresh_q && |(moved_x & moved_y));
      c_single_move_y : cover (fresh_q && |(moved_y & ~moved_x));
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && !first_q && !fresh_q) begin
      p_held_x : assert (quadrant_x == quadrant_x_q);
      p_held_y : assert (quadrant_y == quadrant_y_q);
    end
  end
`endif

  // Assertions
`ifndef SYNTHESIS
`ifndef FORMAL
  a_contract :
  assert property (@(posedge clk_i) disable iff (!rst_ni) contract_ok);
  a_move_at_pilot_x :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fresh_q |-> (moved_x & ~pilot_lane_q) == '0);
  a_move_at_pilot_y :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fresh_q |-> (moved_y & ~pilot_lane_q) == '0);
  a_slip_flags_move :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fresh_q |-> slip_o == |{moved_x, moved_y});
  a_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !advance_i |=> $stable(
      quadrant_x
  ) && $stable(
      quadrant_y
  ));
`endif
`endif

endmodule
