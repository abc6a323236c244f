// Stream order, delivery and progress at the ports of the 12-lane top
module cpr_top_order_fv
  import cpr_pkg::*;
#(
    parameter int unsigned CountWidth = 6
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      in_valid_i,
    input  logic   [        CPR_CFG_LAYOUT.lanes-1:0] frame_start_i,
    input  cplx8_t [        CPR_CFG_LAYOUT.lanes-1:0] x_i,
    input  cplx8_t [        CPR_CFG_LAYOUT.lanes-1:0] y_i,
    input  logic                                      out_ready_i,
    input  logic                                      psel_i,
    input  logic                                      penable_i,
    input  logic   [                ApbAddrWidth-1:0] paddr_i,
    input  logic   [$clog2(CPR_CFG_LAYOUT.lanes)-1:0] first_lane_i,
    input  logic   [$clog2(CPR_CFG_LAYOUT.lanes)-1:0] second_lane_i,
    input  logic                                      pick_first_i,
    input  logic                                      pick_second_i,
    input  logic   [                  CountWidth-1:0] watch_i,
    input  logic   [        CPR_CFG_LAYOUT.lanes-1:0] tag_i,
    output logic                                      in_ready_o,
    output logic                                      out_valid_o,
    output logic   [        CPR_CFG_LAYOUT.lanes-1:0] out_frame_start_o,
    output logic                                      pready_o
);

  localparam int unsigned Lanes = CPR_CFG_LAYOUT.lanes;

  // Fixed latency and the two-entry output buffer
  localparam int unsigned FixedLatency = 38;
  localparam int unsigned BufferDepth = 2;
  localparam int unsigned Capacity = FixedLatency + BufferDepth;
  localparam int unsigned AgeWidth = $clog2(FixedLatency + 1);

  // Longest run of cycles with a beat in flight, out_ready_i high and nothing delivered. The first watched
  // beat may wait one cycle more, because the first cycle of such a run can still be a stall.
  localparam int unsigned Bound = FixedLatency - 1;
  localparam int unsigned FirstBound = FixedLatency;
  localparam int unsigned WaitWidth = $clog2(FirstBound + 2);

  // Rising clock edges from the release of rst_ni to the first cycle that may accept
  localparam int unsigned ReleaseEdges = 3;

  typedef logic [Lanes-1:0] lanes_t;
  typedef logic [CountWidth-1:0] count_t;

  cpr_beat_pkg::in_beat_layout_t in_beat;
  cpr_beat_pkg::out_beat_layout_t out_beat;
  cpr_beat_pkg::apb_req_t apb_req;
  cpr_beat_pkg::apb_resp_t apb_resp;

  logic accept;
  logic deliver;
  lanes_t out_tags;

  logic [1:0] release_q;
  logic live;
  logic live_q;
  logic ready_seen_q;
  logic held_q;
  lanes_t held_tags_q;

  lanes_t first_mark;
  lanes_t second_mark;
  logic take_first;
  logic take_second;
  logic first_shown;
  logic second_shown;
  logic first_out;
  logic second_out;
  logic first_sent_q;
  logic first_shown_q;
  logic first_got_q;
  logic second_sent_q;
  logic second_got_q;
  logic [AgeWidth-1:0] first_age_q;
  logic first_due;
  logic first_busy;
  logic [WaitWidth-1:0] first_wait_q;

  count_t in_count_q;
  count_t out_count_q;
  count_t in_flight;
  logic watched_in;
  logic tag_out;
  logic busy;
  logic [WaitWidth-1:0] wait_q;

  // Read-only register traffic
  always_comb begin
    apb_req = '0;
    apb_req.psel = psel_i;
    apb_req.penable = penable_i;
    apb_req.paddr = paddr_i;
  end

  assign pready_o = apb_resp.pready;

  // The frame-start vector rides through the engine unchanged, so we tag beats with it and leave the
  // symbols free. Two tagging schemes, the marks and the counts, share the harness.
  always_comb begin
    in_beat.frame_start = frame_start_i;
    in_beat.x = x_i;
    in_beat.y = y_i;
  end

  cpr_top_layout u_top (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(in_valid_i),
      .in_ready_o(in_ready_o),
      .in_beat_i(in_beat),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_beat_o(out_beat),
      .apb_req_i(apb_req),
      .apb_resp_o(apb_resp)
  );

  assign accept = in_valid_i && in_ready_o;
  assign deliver = out_valid_o && out_ready_i;
  assign out_tags = out_beat.frame_start;
  assign out_frame_start_o = out_tags;

  // Reset release as the ports see it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q <= '0;
    end else if (!live) begin
      release_q <= release_q + 1'b1;
    end
  end

  assign live = release_q == 2'(ReleaseEdges);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
      ready_seen_q <= 1'b0;
      held_q <= 1'b0;
      held_tags_q <= '0;
    end else begin
      live_q <= live;
      ready_seen_q <= out_ready_i;
      held_q <= out_valid_o && !out_ready_i;
      held_tags_q <= out_tags;
    end
  end

  // Marks of the two watched beats, each a one-hot vector in its own lane that no other beat sets. The
  // second may be shown only after the first was delivered.
  assign first_mark = lanes_t'(1) << first_lane_i;
  assign second_mark = lanes_t'(1) << second_lane_i;
  assign take_first = accept && !first_sent_q && pick_first_i;
  assign take_second = accept && first_sent_q && !second_sent_q && pick_second_i;
  assign first_shown = out_valid_o && out_tags[first_lane_i];
  assign second_shown = out_valid_o && out_tags[second_lane_i];
  assign first_out = first_shown && out_ready_i;
  assign second_out = second_shown && out_ready_i;

  // The first watched beat is due in the L-th cycle that advances the pipeline after its acceptance
  assign first_due = first_sent_q && !first_shown_q && in_ready_o &&
      first_age_q == AgeWidth'(FixedLatency - 1);
  assign first_busy = first_sent_q && !first_got_q && out_ready_i && !first_out;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_sent_q  <= 1'b0;
      first_shown_q <= 1'b0;
      first_got_q   <= 1'b0;
      second_sent_q <= 1'b0;
      second_got_q  <= 1'b0;
      first_age_q   <= '0;
      first_wait_q  <= '0;
    end else begin
      first_sent_q  <= first_sent_q || take_first;
      first_shown_q <= first_shown_q || (first_sent_q && first_shown);
      first_got_q   <= first_got_q || first_out;
      second_sent_q <= second_sent_q || take_second;
      second_got_q  <= second_got_q || second_out;
      if (first_sent_q && in_ready_o && first_age_q != AgeWidth'(FixedLatency)) begin
        first_age_q <= first_age_q + 1'b1;
      end
      first_wait_q <= first_busy ? first_wait_q + 1'b1 : '0;
    end
  end

  // Beats accepted and delivered, which wrap and so repeat the watch every 2^CountWidth beats. The
  // accepted beat at index watch_i alone carries tag_i, and the beat delivered at that index must carry it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_count_q <= '0;
      out_count_q <= '0;
      wait_q <= '0;
    end else begin
      if (accept) begin
        in_count_q <= in_count_q + 1'b1;
      end
      if (deliver) begin
        out_count_q <= out_count_q + 1'b1;
      end
      wait_q <= busy ? wait_q + 1'b1 : '0;
    end
  end

  assign in_flight = in_count_q - out_count_q;
  assign watched_in = in_count_q == watch_i;
  assign tag_out = out_tags == tag_i;
  assign busy = in_flight != '0 && out_ready_i && !deliver;

  // Properties for the prover, in the one-expression form it takes. The checks and assumptions of each
  // scheme are named after it, so that a run can drop the other scheme.
`ifdef FORMAL
  logic first_q = 1'b1;
  logic access_q = 1'b0;
  logic [ApbAddrWidth-1:0] access_addr_q = '0;
  logic [$bits(first_lane_i)-1:0] first_lane_q = '0;
  logic [$bits(second_lane_i)-1:0] second_lane_q = '0;
  count_t watch_q = '0;
  lanes_t tag_q = '0;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
    access_q <= psel_i && !(penable_i && apb_resp.pready);
    access_addr_q <= paddr_i;
    first_lane_q <= first_lane_i;
    second_lane_q <= second_lane_i;
    watch_q <= watch_i;
    tag_q <= tag_i;
  end

  // Reset first, and the APB protocol with reads only
  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
    assume (!penable_i || psel_i);
    assume (access_q || !penable_i);
    if (access_q && rst_ni) begin
      assume (psel_i && penable_i && paddr_i == access_addr_q);
    end
  end

  // Marks
  always_comb begin
    assume_mark_lanes :
    assume (32'(first_lane_i) < Lanes && 32'(second_lane_i) < Lanes &&
            first_lane_i != second_lane_i);
    if (!first_q) begin
      assume_mark_fixed : assume (first_lane_i == first_lane_q && second_lane_i == second_lane_q);
    end
    if (accept) begin
      assume_mark_first :
      assume (take_first ? frame_start_i == first_mark : !frame_start_i[first_lane_i]);
      assume_mark_second :
      assume (take_second ? frame_start_i == second_mark : !frame_start_i[second_lane_i]);
    end
  end

  // Counts
  always_comb begin
    if (!first_q) begin
      assume_count_fixed : assume (watch_i == watch_q && tag_i == tag_q);
    end
    if (accept) begin
      assume_count_tag : assume ((frame_start_i == tag_i) == watched_in);
    end
  end

  always_comb begin
    if (rst_ni) begin
      p_quiet_in_release : assert (live || (!in_ready_o && !out_valid_o));
      p_ready_at_release : assert (!live || live_q || in_ready_o);
      p_ready_after_ready : assert (!ready_seen_q || !live || in_ready_o);
      p_valid_held : assert (!held_q || (out_valid_o && out_tags == held_tags_q));

      p_mark_first_shown :
      assert (!first_shown || (first_sent_q && !first_got_q && out_tags == first_mark &&
                               (first_shown_q || first_due)));
      p_mark_first_due : assert (!first_due || first_shown);
      p_mark_second_shown :
      assert (!second_shown || (second_sent_q && !second_got_q && first_got_q &&
                                out_tags == second_mark));
      p_mark_delivery_bound : assert (first_wait_q <= WaitWidth'(FirstBound));

      p_count_order : assert (!deliver || tag_out == (out_count_q == watch_i));
      p_count_in_flight_bounded : assert (in_flight <= count_t'(Capacity));
      p_count_nothing_from_nothing : assert (!out_valid_o || in_flight != '0);
      p_count_delivery_bound : assert (wait_q <= WaitWidth'(Bound));

      c_full_stall : cover (in_valid_i && !in_ready_o && deliver);
      c_mark_second_delivered :
      cover (second_out && first_lane_i == 4'd11 && second_lane_i == 4'd0);
      c_mark_bound_reached : cover (first_wait_q == WaitWidth'(FirstBound - 1));
      c_count_watched_delivered : cover (deliver && tag_out && watch_i == count_t'(2));
      c_count_bound_reached : cover (wait_q == WaitWidth'(Bound));
    end else begin
      p_quiet_in_reset : assert (!in_ready_o && !out_valid_o);
    end
  end
`endif

  // Assertions
`ifndef SYNTHESIS
`ifndef FORMAL
  a_quiet_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !in_ready_o && !out_valid_o);
  a_quiet_in_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !live |-> !in_ready_o && !out_valid_o);
  a_ready_at_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni) live && !live_q |-> in_ready_o);
  a_ready_after_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_ready_i && live |=> in_ready_o);
  a_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_tags
  ));

  a_mark_first_shown :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    first_shown |-> first_sent_q && !first_got_q && out_tags == first_mark &&
      (first_shown_q || first_due));
  a_mark_first_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni) first_due |-> first_shown);
  a_mark_second_shown :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    second_shown |-> second_sent_q && !second_got_q && first_got_q && out_tags == second_mark);
  a_mark_delivery_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    first_busy [* FirstBound] |=> !first_busy);

  a_count_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    deliver |-> tag_out == (out_count_q == watch_i));
  a_count_in_flight_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_flight <= count_t'(Capacity));
  a_count_nothing_from_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> in_flight != '0);
  a_count_delivery_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy [* Bound] |=> !busy);
`endif
`endif

endmodule
