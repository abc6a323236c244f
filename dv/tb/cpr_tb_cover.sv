// Functional cover points at the ports of cpr_top
module cpr_tb_cover #(
    parameter type in_beat_t = logic,
    parameter type out_beat_t = logic,
    parameter type apb_req_t = logic,
    parameter type apb_resp_t = logic,
    parameter int unsigned Lanes = 48
) (
    input logic      clk_i,
    input logic      rst_ni,
    input logic      in_valid_i,
    input logic      in_ready_i,
    input in_beat_t  in_beat_i,
    input logic      out_valid_i,
    input logic      out_ready_i,
    input out_beat_t out_beat_i,
    input apb_req_t  apb_req_i,
    input apb_resp_t apb_resp_i
);

  localparam int unsigned ResetSyncEdges = 3;
  localparam int unsigned LongGap = 4;

  // Port state kept by the testbench
  int unsigned released;
  int unsigned idle;
  int unsigned in_flight;
  logic        after_beat;
  logic        gap_stalled;
  logic        apb_held;
  logic        rst_before;

  // Port events
  logic        running;
  logic        first_cycle;
  logic        accept;
  logic        deliver;
  logic        apb_done;
  logic        apb_access;
  logic        reset_fall;
  logic        outer_decision;
  int unsigned frame_starts;
  int unsigned pilots;

  assign running = rst_ni && released >= ResetSyncEdges;
  assign first_cycle = rst_ni && released == ResetSyncEdges;
  assign accept = running && in_valid_i && in_ready_i;
  assign deliver = running && out_valid_i && out_ready_i;
  assign apb_access = apb_req_i.psel && apb_req_i.penable;
  assign apb_done = apb_access && apb_resp_i.pready;
  assign reset_fall = rst_before && !rst_ni;
  assign frame_starts = $countones(in_beat_i.frame_start);
  assign pilots = $countones(out_beat_i.pilot_mask);

  always_comb begin
    outer_decision = 1'b0;
    for (int lane = 0; lane < Lanes; lane++) begin
      outer_decision |= |out_beat_i.hard_x[lane][3:2];
      outer_decision |= |out_beat_i.hard_y[lane][3:2];
    end
  end

  // Sampled like the properties below, so reset is taken at the clock edge and the beats in flight at
  // that edge stay visible to reset_with_beats_in_flight
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      released <= 0;
      idle <= 0;
      in_flight <= 0;
      after_beat <= 1'b0;
      gap_stalled <= 1'b0;
    end else begin
      if (released <= ResetSyncEdges) released <= released + 1;
      in_flight <= in_flight + accept - deliver;
      if (accept) begin
        idle <= 0;
        after_beat <= 1'b1;
        gap_stalled <= 1'b0;
      end else if (running && !in_valid_i) begin
        if (idle < LongGap) idle <= idle + 1;
        if (!in_ready_i) gap_stalled <= 1'b1;
      end
    end
  end

  // First edge after a fall of rst_ni. The power-on fall comes before any edge, so it does not count.
  initial rst_before = 1'b0;
  always @(posedge clk_i) rst_before <= rst_ni;

  // An access is held when its access phase sees PREADY low while the engine is in reset
  always @(posedge clk_i) begin
    if (!apb_req_i.psel || apb_done) apb_held <= 1'b0;
    else if (apb_req_i.penable && !running) apb_held <= 1'b1;
  end

  // Idle gaps before an accepted beat
  idle_gap_0 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && after_beat && idle == 0);
  idle_gap_1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && after_beat && idle == 1);
  idle_gap_2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && after_beat && idle == 2);
  idle_gap_3 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && after_beat && idle == 3);
  idle_gap_4_or_more :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && after_beat && idle >= LongGap);

  // Stalls and backpressure
  stall_in_input_gap :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && after_beat && gap_stalled);
  stall_with_beat_waiting :
  cover property (@(posedge clk_i) disable iff (!rst_ni) running && in_valid_i && !in_ready_i);
  output_buffer_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) running && !in_ready_i && out_valid_i);
  demapper_waits_for_valid :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      running && !out_valid_i && !out_ready_i ##1 out_valid_i && !out_ready_i);

  // Frame starts of accepted beats
  frame_start_lane_0 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && in_beat_i.frame_start[0]);
  frame_start_middle_lane :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      accept && |in_beat_i.frame_start[Lanes-2:1]);
  frame_start_last_lane :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && in_beat_i.frame_start[Lanes-1]);
  frame_start_two_in_beat :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && frame_starts >= 2);

  // Pilots and flags of delivered beats
  pilots_in_beat_0 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) deliver && pilots == 0);
  pilots_in_beat_1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) deliver && pilots == 1);
  pilots_in_beat_2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) deliver && pilots == 2);
  pilots_in_beat_3 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) deliver && pilots == 3);
  slip_flag :
  cover property (@(posedge clk_i) disable iff (!rst_ni) deliver && out_beat_i.slip);
  pilot_error_x :
  cover property (@(posedge clk_i) disable iff (!rst_ni) deliver && out_beat_i.pilot_error_x);
  pilot_error_y :
  cover property (@(posedge clk_i) disable iff (!rst_ni) deliver && out_beat_i.pilot_error_y);
  qam16_outer_decision :
  cover property (@(posedge clk_i) disable iff (!rst_ni) deliver && outer_decision);

  // Register port
  apb_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) apb_done && apb_req_i.pwrite);
  apb_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni) apb_done && !apb_req_i.pwrite);
  apb_slave_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) apb_done && apb_resp_i.pslverr);
  apb_partial_strobe_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_done && apb_req_i.pwrite && apb_req_i.pstrb != 4'b1111);

  // Reset
  apb_first_cycle_after_reset :
  cover property (@(posedge clk_i) disable iff (!rst_ni) first_cycle && apb_done);
  apb_held_through_reset :
  cover property (@(posedge clk_i) disable iff (!rst_ni) apb_done && apb_held);
  beat_first_cycle_after_reset :
  cover property (@(posedge clk_i) disable iff (!rst_ni) first_cycle && accept);
  reset_with_beats_in_flight :
  cover property (@(posedge clk_i) !rst_ni && in_flight > 0);
  beat_offered_at_reset_fall :
  cover property (@(posedge clk_i) reset_fall && in_valid_i);
  apb_read_at_reset_fall :
  cover property (@(posedge clk_i) reset_fall && apb_access && !apb_req_i.pwrite);
  apb_write_at_reset_fall :
  cover property (@(posedge clk_i) reset_fall && apb_access && apb_req_i.pwrite);

endmodule
