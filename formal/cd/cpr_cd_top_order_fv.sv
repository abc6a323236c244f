// Stream order, latency, the stall rule and the reset release at the ports of the compensator's layout top
module cpr_cd_top_order_fv
  import cpr_cd_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    in_valid_i,
    input  logic                    out_ready_i,
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic [ApbAddrWidth-1:0] paddr_i,
    input  logic                    pwrite_i,
    input  logic [            31:0] pwdata_i,
    input  logic [             3:0] pstrb_i,
    input  logic                    pick_first_i,
    input  logic                    pick_second_i,
    output logic                    in_ready_o,
    output logic                    out_valid_o,
    output logic                    pready_o
);

  localparam cpr_cd_cfg_t Cfg = CPR_CD_CFG_LAYOUT;
  localparam int unsigned Samples = Cfg.samples;
  localparam int unsigned Points = Cfg.points;
  localparam int unsigned Latency = latency(Cfg);
  // The reset bank delays the stream by P/2 samples, so output sample j is input sample j - Delay of the
  // same beat, or of the beat before for the first samples
  localparam int unsigned Delay = Cfg.history / 2;
  // Marks are whole beats of 32 or 64 in X, which pass the transforms and the reset bank exactly, also
  // where the block joins two beats
  localparam int unsigned MarkShift = 5;
  // Longest run of cycles with a beat in flight, out_ready_i high and nothing delivered, and one more for a
  // given beat, whose run can begin with a stall
  localparam int unsigned Bound = Latency - 1;
  localparam int unsigned FirstBound = Latency;
  localparam int unsigned WaitWidth = $clog2(FirstBound + 2);
  localparam int unsigned AgeWidth = $clog2(Latency + 1);
  // Rising clock edges from the release of rst_ni to the first cycle that may accept
  localparam int unsigned ReleaseEdges = 3;

  typedef cplx_coef_t [Points-1:0] bank_t;

  function automatic bank_t reset_bank();
    bank_t bank;
    for (int unsigned k = 0; k < Points; k++) begin
      bank[k] = delay_coef(Points, k);
    end
    return bank;
  endfunction

  function automatic cpr_pkg::sample_t marked(logic [1:0] marks);
    return cpr_pkg::sample_t'(marks) <<< MarkShift;
  endfunction

  // The reset bank, which the bounded run drives into the multiply
  (* keep *) bank_t delay_bank;
  assign delay_bank = reset_bank();

  cpr_cd_beat_pkg::beat_layout_t in_beat;
  cpr_cd_beat_pkg::beat_layout_t out_beat;
  cpr_cd_beat_pkg::apb_req_t apb_req;
  cpr_cd_beat_pkg::apb_resp_t apb_resp;

  logic accept;
  logic deliver;
  logic [1:0] release_q;
  logic live;
  logic live_q;
  logic ready_seen_q;
  logic held_q;
  cpr_cd_beat_pkg::beat_layout_t held_beat_q;

  // Reference of the stream: the valid slots by advancing cycles done, and the beats in the buffer
  logic [Latency-1:1] slot_q;
  logic enter;
  logic [1:0] buffered_q;
  logic in_flight;
  logic delivered_q;
  logic busy;
  logic [WaitWidth-1:0] wait_q;

  logic [1:0] marks;
  logic [1:0] shown_marks;
  logic [1:0] history_marks;
  logic lanes_ok;
  logic take_first;
  logic take_second;
  logic first_sent_q;
  logic first_got_q;
  logic after_got_q;
  logic second_sent_q;
  logic second_got_q;
  logic [AgeWidth-1:0] first_age_q;
  logic first_shown;
  logic second_shown;
  logic first_due;
  logic first_busy;
  logic [WaitWidth-1:0] first_wait_q;

  // Register traffic, which the proofs keep to reads
  always_comb begin
    apb_req = '0;
    apb_req.psel = psel_i;
    apb_req.penable = penable_i;
    apb_req.paddr = paddr_i;
    apb_req.pwrite = pwrite_i;
    apb_req.pwdata = pwdata_i;
    apb_req.pstrb = pstrb_i;
  end

  assign pready_o = apb_resp.pready;

  // Two beats picked freely among the accepted ones carry marks in every X sample, and Y is zero
  assign take_first = accept && pick_first_i && !first_sent_q;
  assign take_second = accept && pick_second_i && first_sent_q && !second_sent_q;
  assign marks = {take_second, take_first};

  always_comb begin
    for (int s = 0; s < Samples; s++) begin
      in_beat.x[s] = '{re: marked(marks), im: '0};
      in_beat.y[s] = '0;
    end
  end

  cpr_cd_top_layout u_top (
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

  assign accept  = in_valid_i && in_ready_o;
  assign deliver = out_valid_o && out_ready_i;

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
    end else begin
      live_q <= live;
      ready_seen_q <= out_ready_i;
      held_q <= out_valid_o && !out_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    held_beat_q <= out_beat;
  end

  // Reference slots. A beat enters the buffer at the end of its latency-th advancing cycle, counting its
  // acceptance as the first, and the ingress is ready exactly in the advancing cycles.
  assign enter = in_ready_o && slot_q[Latency-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
      buffered_q <= '0;
      delivered_q <= 1'b0;
      wait_q <= '0;
    end else begin
      if (in_ready_o) begin
        slot_q <= {slot_q[Latency-2:1], accept};
      end
      buffered_q <= buffered_q + 2'(enter) - 2'(deliver);
      delivered_q <= delivered_q || deliver;
      wait_q <= busy ? wait_q + 1'b1 : '0;
    end
  end

  assign in_flight = slot_q != '0 || buffered_q != '0;
  assign busy = in_flight && out_ready_i && !deliver;

  // Shown beat: sample j is the mark of its own beat from sample Delay on, and of the beat before below,
  // which is zero before the first beat
  assign shown_marks = out_beat.x[Delay].re[MarkShift+:2];
  assign history_marks = out_beat.x[0].re[MarkShift+:2];

  always_comb begin
    lanes_ok = 1'b1;
    for (int j = 0; j < Samples; j++) begin
      lanes_ok &= out_beat.x[j].im == '0;
      if (j >= Delay) begin
        lanes_ok &= out_beat.x[j].re == marked(shown_marks);
      end else if (delivered_q) begin
        lanes_ok &= out_beat.x[j].re == marked(history_marks);
      end else begin
        lanes_ok &= out_beat.x[j].re == '0;
      end
    end
  end

  // Marked beats, with the latency of the first in advancing cycles, its acceptance being the first
  assign first_shown  = out_valid_o && shown_marks[0];
  assign second_shown = out_valid_o && shown_marks[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_sent_q  <= 1'b0;
      first_got_q   <= 1'b0;
      after_got_q   <= 1'b0;
      second_sent_q <= 1'b0;
      second_got_q  <= 1'b0;
      first_age_q   <= '0;
      first_wait_q  <= '0;
    end else begin
      first_sent_q  <= first_sent_q || take_first;
      first_got_q   <= first_got_q || (first_shown && out_ready_i);
      after_got_q   <= after_got_q || (first_got_q && deliver);
      second_sent_q <= second_sent_q || take_second;
      second_got_q  <= second_got_q || (second_shown && out_ready_i);
      if (take_first) begin
        first_age_q <= AgeWidth'(1);
      end else if (first_sent_q && in_ready_o && first_age_q != AgeWidth'(Latency)) begin
        first_age_q <= first_age_q + 1'b1;
      end
      first_wait_q <= first_busy ? first_wait_q + 1'b1 : '0;
    end
  end

  assign first_due  = first_sent_q && !first_got_q && first_age_q == AgeWidth'(Latency);
  assign first_busy = first_sent_q && !first_got_q && out_ready_i && !(first_shown && out_ready_i);

  // Properties for the prover, in the one-expression form it takes. The checks that read the samples are
  // named p_data_, and only the bounded run keeps them.
`ifdef FORMAL
  logic first_q = 1'b1;
  logic access_q = 1'b0;
  logic [ApbAddrWidth-1:0] access_addr_q = '0;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
    access_q <= psel_i && !(penable_i && apb_resp.pready);
    access_addr_q <= paddr_i;
  end

  // Reset first, and the APB protocol with reads only, so that the banks keep their reset values
  always_comb begin
    if (first_q) begin
      assume_reset_first : assume (!rst_ni);
    end
    assume_read_only : assume (!pwrite_i);
    assume_enable_in_select : assume (!penable_i || psel_i);
    assume_enable_after_setup : assume (access_q || !penable_i);
    if (access_q && rst_ni) begin
      assume_access_held : assume (psel_i && penable_i && paddr_i == access_addr_q);
    end
  end

  always_comb begin
    if (rst_ni) begin
      p_quiet_in_release : assert (live || (!in_ready_o && !out_valid_o && !pready_o));
      p_ready_at_release : assert (!live || live_q || (in_ready_o && pready_o));
      p_ready_after_ready : assert (!ready_seen_q || !live || in_ready_o);
      p_valid_held : assert (!held_q || out_valid_o);
      p_data_beat_held : assert (!held_q || out_beat == held_beat_q);
      p_stall_iff_full : assert (!live || in_ready_o == (buffered_q != 2'd2));
      p_buffer_within_two : assert (buffered_q <= 2'd2);
      p_valid_iff_buffered : assert (out_valid_o == (buffered_q != '0));
      p_delivery_bound : assert (wait_q <= WaitWidth'(Bound));
      p_data_lanes_in_place : assert (!out_valid_o || lanes_ok);
      p_data_first_once :
      assert (!first_shown || (first_sent_q && !first_got_q && first_age_q == AgeWidth'(Latency)));
      p_data_first_due : assert (!first_due || out_valid_o);
      p_data_first_delivery_bound : assert (first_wait_q <= WaitWidth'(FirstBound));
      p_data_second_after_first :
      assert (!second_shown || (second_sent_q && !second_got_q && first_got_q));
      p_data_history_of_first :
      assert (!(out_valid_o && history_marks[0]) || (first_got_q && !after_got_q));
      p_data_history_after_first :
      assert (!(out_valid_o && first_got_q && !after_got_q) || history_marks[0]);
      c_full_stall : cover (in_valid_i && !in_ready_o && deliver);
      c_bound_reached : cover (wait_q == WaitWidth'(Bound));
      c_second_delivered : cover (second_shown && out_ready_i && delivered_q);
      c_history_delivered : cover (deliver && history_marks[0]);
    end else begin
      p_quiet_in_reset : assert (!in_ready_o && !out_valid_o && !pready_o);
    end
  end
`endif

  // Assertions
`ifndef SYNTHESIS
`ifndef FORMAL
  // verilator lint_off SYNCASYNCNET
  a_quiet_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !in_ready_o && !out_valid_o && !pready_o);
  // verilator lint_on SYNCASYNCNET
  a_quiet_in_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !live |-> !in_ready_o && !out_valid_o && !pready_o);
  a_ready_at_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni) live && !live_q |-> in_ready_o && pready_o);
  a_ready_after_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_ready_i && live |=> in_ready_o);
  a_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_beat
  ));
  a_stall_iff_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) live |-> in_ready_o == (buffered_q != 2'd2));
  a_buffer_within_two :
  assert property (@(posedge clk_i) disable iff (!rst_ni) buffered_q <= 2'd2);
  a_valid_iff_buffered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o == (buffered_q != '0));
  a_delivery_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy [* Bound] |=> !busy);
  a_lanes_in_place :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> lanes_ok);
  a_first_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      first_shown |-> first_sent_q && !first_got_q && first_age_q == AgeWidth'(Latency));
  a_first_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni) first_due |-> out_valid_o);
  a_first_delivery_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) first_busy [* FirstBound] |=> !first_busy);
  a_second_after_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      second_shown |-> second_sent_q && !second_got_q && first_got_q);
  a_history_of_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && history_marks[0] |-> first_got_q && !after_got_q);
  a_history_after_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && first_got_q && !after_got_q |-> history_marks[0]);
`endif
`endif

endmodule
