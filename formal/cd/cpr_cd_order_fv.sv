// Stream skeleton of the compensator, with its ingress, a delay standing in for the transforms and the
// multiply, and its output unit
`include "cpr_cd_typedef.svh"

module cpr_cd_order_fv #(
    parameter int unsigned Samples = 3,
    parameter int unsigned Points = 4,
    parameter int unsigned History = 1,
    // Stand-in stages, those of the layout build's two transforms and multiply
    parameter int unsigned Stages = 2 * cpr_cd_pkg::fft_latency(32) + cpr_cd_pkg::LatencyMult
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic in_valid_i,
    input  logic out_ready_i,
    input  logic apply_tag_i,
    input  logic pick_first_i,
    input  logic pick_second_i,
    output logic in_ready_o,
    output logic out_valid_o
);

  import cpr_cd_pkg::*;

  localparam cpr_cd_cfg_t Cfg = '{samples: Samples, points: Points, history: History};
  localparam int unsigned TimeWidth = fft_out_width(Points, 1'b1);
  localparam int unsigned StreamLatency = LatencyIngress + Stages + LatencyOutput;
  // A value of v in the output LSB is 8v + Fraction before the output's round_3, which drops the fraction
  localparam int unsigned Fraction = 3;

  // Longest run of cycles with a beat in flight, out_ready_i high and nothing delivered. In such a run the
  // buffer is empty, so the pipeline advances, and a beat accepted just before it is shown in its last
  // cycle. A given beat may wait one cycle more, because the first cycle of its run can still be a stall.
  localparam int unsigned Bound = StreamLatency - 1;
  localparam int unsigned FirstBound = StreamLatency;
  localparam int unsigned WaitWidth = $clog2(FirstBound + 2);
  localparam int unsigned AgeWidth = $clog2(StreamLatency + 1);

  `CPR_CD_TYPEDEF_BEAT(beat_t, Samples)

  typedef logic signed [TimeWidth-1:0] time_part_t;
  typedef struct packed {
    time_part_t re;
    time_part_t im;
  } cplx_time_t;
  typedef struct packed {
    cplx8_t [Samples-1:0] y;
    cplx8_t [Samples-1:0] x;
  } kept_t;

  logic stall_q;
  logic advance;
  logic stall_request;
  logic live_q;

  beat_t in_beat;
  info_t ingress_info;
  cplx8_t [Points-1:0] block_x;
  cplx8_t [Points-1:0] block_y;
  kept_t picked;
  kept_t delayed;
  info_t [Stages-1:0] stage_info_q;
  cplx_time_t [Samples-1:0] time_x;
  cplx_time_t [Samples-1:0] time_y;
  beat_t out_beat;
  logic saturated_valid;
  logic [$clog2(4*Samples+1)-1:0] saturated_count;

  logic accept;
  logic deliver;
  logic [1:0] marks;
  logic [1:0] shown_marks;
  logic [1:0] history_marks;
  logic lanes_ok;

  // Reference of the stream: the valid slots by advancing cycles done, and the beats in the buffer
  logic [StreamLatency-1:1] slot_q;
  logic enter;
  logic [1:0] buffered_q;

  logic in_flight;
  logic delivered_q;
  logic busy;
  logic [WaitWidth-1:0] wait_q;
  logic ready_seen_q;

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

  // Source
  // Two beats picked freely among the accepted ones carry marks in the real parts of their samples, the
  // first in bit 0 and a later one in bit 1, and the imaginary parts hold the sample index. Because the two
  // beats are free, the checks on them cover the order of any pair, and the proof needs no counting
  // invariant.
  assign accept = in_valid_i && in_ready_o;
  assign take_first = accept && pick_first_i && !first_sent_q;
  assign take_second = accept && pick_second_i && first_sent_q && !second_sent_q;
  assign marks = {take_second, take_first};

  always_comb begin
    for (int s = 0; s < Samples; s++) begin
      in_beat.x[s] = '{re: cpr_pkg::sample_t'(marks), im: cpr_pkg::sample_t'(s)};
      in_beat.y[s] = '{re: cpr_pkg::sample_t'(marks), im: cpr_pkg::sample_t'(Samples + s)};
    end
  end

  // Registered stall of the top
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q <= 1'b1;
      live_q  <= 1'b0;
    end else begin
      stall_q <= stall_request;
      live_q  <= 1'b1;
    end
  end

  assign advance = !stall_q;

  cpr_cd_ingress #(
      .CFG(Cfg),
      .beat_t(beat_t)
  ) u_ingress (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .advance_i(advance),
      .in_valid_i(in_valid_i),
      .in_ready_o(in_ready_o),
      .in_beat_i(in_beat),
      .apply_tag_i(apply_tag_i),
      .accept_o(),
      .started_o(),
      .beat_count_o(),
      .info_o(ingress_info),
      .block_x_o(block_x),
      .block_y_o(block_y)
  );

  // Stand-in of the transforms and the multiply. X keeps the beat's own samples, as the reset bank does up
  // to its delay, and Y is shifted by P so that its first samples read the history.
  always_comb begin
    for (int j = 0; j < Samples; j++) begin
      picked.x[j] = block_x[History+j];
      picked.y[j] = block_y[j];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_info_q <= '0;
    end else if (advance) begin
      stage_info_q <= {stage_info_q[Stages-2:0], ingress_info};
    end
  end

  cpr_pipe #(
      .Depth (Stages),
      .data_t(kept_t)
  ) u_stages (
      .clk_i(clk_i),
      .advance_i(advance),
      .data_i(picked),
      .data_o(delayed)
  );

  always_comb begin
    for (int j = 0; j < Samples; j++) begin
      time_x[j].re = (time_part_t'(delayed.x[j].re) <<< OutputShift) + time_part_t'(Fraction);
      time_x[j].im = (time_part_t'(delayed.x[j].im) <<< OutputShift) + time_part_t'(Fraction);
      time_y[j].re = (time_part_t'(delayed.y[j].re) <<< OutputShift) + time_part_t'(Fraction);
      time_y[j].im = (time_part_t'(delayed.y[j].im) <<< OutputShift) + time_part_t'(Fraction);
    end
  end

  cpr_cd_output #(
      .CFG(Cfg),
      .beat_t(beat_t)
  ) u_output (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .advance_i(advance),
      .info_i(stage_info_q[Stages-1]),
      .time_x_i(time_x),
      .time_y_i(time_y),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_beat_o(out_beat),
      .stall_request_o(stall_request),
      .saturated_valid_o(saturated_valid),
      .saturated_count_o(saturated_count)
  );

  assign deliver = out_valid_o && out_ready_i;

  // Shown beat, with its marks in each sample and the history in the first P samples of Y, which are zero
  // for the first beat after reset
  assign shown_marks = out_beat.x[0].re[1:0];
  assign history_marks = out_beat.y[0].re[1:0];

  always_comb begin
    lanes_ok = 1'b1;
    for (int j = 0; j < Samples; j++) begin
      lanes_ok &= out_beat.x[j].re == cpr_pkg::sample_t'(shown_marks);
      lanes_ok &= out_beat.x[j].im == cpr_pkg::sample_t'(j);
      if (j >= History) begin
        lanes_ok &= out_beat.y[j].re == cpr_pkg::sample_t'(shown_marks);
        lanes_ok &= out_beat.y[j].im == cpr_pkg::sample_t'(Samples + j - History);
      end else if (delivered_q) begin
        lanes_ok &= out_beat.y[j].re == cpr_pkg::sample_t'(history_marks);
        lanes_ok &= out_beat.y[j].im == cpr_pkg::sample_t'(2 * Samples - History + j);
      end else begin
        lanes_ok &= out_beat.y[j] == '0;
      end
    end
  end

  // Reference slots. A beat enters the buffer at the end of its latency-th advancing cycle, counting its
  // acceptance as the first.
  assign enter = advance && slot_q[StreamLatency-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
      buffered_q <= '0;
    end else begin
      if (advance) begin
        slot_q <= {slot_q[StreamLatency-2:1], accept};
      end
      buffered_q <= buffered_q + 2'(enter) - 2'(deliver);
    end
  end

  // Marked beats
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
      end else if (first_sent_q && advance && first_age_q != AgeWidth'(StreamLatency)) begin
        first_age_q <= first_age_q + 1'b1;
      end
      first_wait_q <= first_busy ? first_wait_q + 1'b1 : '0;
    end
  end

  // The first marked beat has passed every stage after its latency, so it then sits in the buffer
  assign first_due  = first_sent_q && !first_got_q && first_age_q == AgeWidth'(StreamLatency);
  assign first_busy = first_sent_q && !first_got_q && out_ready_i && !(first_shown && out_ready_i);

  // Progress
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delivered_q <= 1'b0;
      wait_q <= '0;
      ready_seen_q <= 1'b0;
    end else begin
      delivered_q <= delivered_q || deliver;
      wait_q <= busy ? wait_q + 1'b1 : '0;
      ready_seen_q <= out_ready_i;
    end
  end

  assign in_flight = slot_q != '0 || buffered_q != '0;
  assign busy = in_flight && out_ready_i && !deliver;

  // Properties for the prover, in the one-expression form it takes. The checks that read the samples are
  // named p_data_.
`ifdef FORMAL
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume_reset_first : assume (!rst_ni);
    end
  end

  always_comb begin
    if (rst_ni) begin
      p_ready_is_advance : assert (in_ready_o == advance);
      p_stopped_in_release : assert (live_q || !advance);
      p_stall_iff_full : assert (!live_q || advance == (buffered_q != 2'd2));
      p_buffer_within_two : assert (buffered_q <= 2'd2);
      p_valid_iff_buffered : assert (out_valid_o == (buffered_q != '0));
      p_count_at_entry : assert (saturated_valid == enter);
      p_data_nothing_saturated : assert (!saturated_valid || saturated_count == '0);
      p_data_lanes_in_place : assert (!out_valid_o || lanes_ok);
      p_data_first_once :
      assert (!first_shown || (first_sent_q && !first_got_q &&
                               first_age_q == AgeWidth'(StreamLatency)));
      p_data_first_due : assert (!first_due || out_valid_o);
      p_data_first_delivery_bound : assert (first_wait_q <= WaitWidth'(FirstBound));
      p_data_second_after_first :
      assert (!second_shown || (second_sent_q && !second_got_q && first_got_q));
      p_data_history_of_first :
      assert (!(out_valid_o && history_marks[0]) || (first_got_q && !after_got_q));
      p_data_history_after_first :
      assert (!(out_valid_o && first_got_q && !after_got_q) || history_marks[0]);
      p_delivery_bound : assert (wait_q <= WaitWidth'(Bound));
      p_ready_after_ready : assert (!ready_seen_q || !live_q || in_ready_o);
      c_bound_reached : cover (wait_q == WaitWidth'(Bound));
      c_first_bound_reached : cover (first_wait_q == WaitWidth'(FirstBound));
      c_full_stall : cover (in_valid_i && !in_ready_o && deliver);
      c_stall_with_beat_arriving : cover (enter && stall_request && !deliver && buffered_q == 2'd1);
      c_second_delivered : cover (second_shown && out_ready_i && delivered_q);
      c_history_delivered : cover (deliver && history_marks[0]);
      c_every_stage_busy : cover (ingress_info.valid && &slot_q && buffered_q == 2'd2);
    end
  end
`endif

  // Assertions
`ifndef SYNTHESIS
`ifndef FORMAL
  a_ready_is_advance :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_ready_o == advance);
  a_stopped_in_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !live_q |-> !advance);
  a_stall_iff_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) live_q |-> advance == (buffered_q != 2'd2));
  a_buffer_within_two :
  assert property (@(posedge clk_i) disable iff (!rst_ni) buffered_q <= 2'd2);
  a_valid_iff_buffered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o == (buffered_q != '0));
  a_count_at_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) saturated_valid == enter);
  a_nothing_saturated :
  assert property (@(posedge clk_i) disable iff (!rst_ni) saturated_valid |-> saturated_count == '0);
  a_lanes_in_place :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> lanes_ok);
  a_first_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      first_shown |-> first_sent_q && !first_got_q && first_age_q == AgeWidth'(StreamLatency));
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
  a_delivery_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy [* Bound] |=> !busy);
  a_ready_after_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_ready_i && live_q |=> in_ready_o);
`endif
`endif

endmodule
