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
  // cycle.
  localparam int unsigned Bound = StreamLatency - 1;
  localparam int unsigned WaitWidth = $clog2(Bound + 2);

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
  logic take_first;
  logic take_second;
  logic first_sent_q;
  logic second_sent_q;
  logic [1:0] marks;
  logic [1:0] shown_marks;
  logic [1:0] history_marks;
  logic lanes_ok;

  // Reference of the stream: the valid slots and their marks by advancing cycles done, the beats in the
  // buffer, and the marks of the last beat delivered
  logic [StreamLatency-1:1] slot_q;
  logic [StreamLatency-1:1][1:0] slot_marks_q;
  logic enter;
  logic [1:0] entering_marks;
  logic [1:0] buffered_q;
  logic [1:0] head_marks_q;
  logic [1:0] tail_marks_q;
  logic [1:0] last_marks_q;
  logic delivered_q;

  logic in_flight;
  logic busy;
  logic [WaitWidth-1:0] wait_q;
  logic ready_seen_q;

  // Source
  // Two beats picked freely among the accepted ones carry marks in the real parts of their samples, the
  // first in bit 0 and a later one in bit 1, and the imaginary parts hold the sample index. Because the two
  // beats are free, the checks on them cover the order and the timing of any pair.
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
  // acceptance as the first, and the buffer hands the beats on in the order they entered.
  assign enter = advance && slot_q[StreamLatency-1];
  assign entering_marks = slot_marks_q[StreamLatency-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_sent_q <= 1'b0;
      second_sent_q <= 1'b0;
      slot_q <= '0;
      slot_marks_q <= '0;
      buffered_q <= '0;
      head_marks_q <= '0;
      tail_marks_q <= '0;
      last_marks_q <= '0;
      delivered_q <= 1'b0;
    end else begin
      first_sent_q  <= first_sent_q || take_first;
      second_sent_q <= second_sent_q || take_second;
      if (advance) begin
        slot_q <= {slot_q[StreamLatency-2:1], accept};
        slot_marks_q <= {slot_marks_q[StreamLatency-2:1], marks};
      end
      buffered_q <= buffered_q + 2'(enter) - 2'(deliver);
      if (deliver && buffered_q == 2'd2) begin
        head_marks_q <= tail_marks_q;
      end else if (enter && (buffered_q == '0 || deliver)) begin
        head_marks_q <= entering_marks;
      end
      if (enter && (buffered_q == 2'd2 || (buffered_q == 2'd1 && !deliver))) begin
        tail_marks_q <= entering_marks;
      end
      if (deliver) begin
        last_marks_q <= head_marks_q;
        delivered_q  <= 1'b1;
      end
    end
  end

  // Progress
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
      ready_seen_q <= 1'b0;
    end else begin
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
      p_delivery_bound : assert (wait_q <= WaitWidth'(Bound));
      p_ready_after_ready : assert (!ready_seen_q || !live_q || in_ready_o);
      p_data_lanes_in_place : assert (!out_valid_o || lanes_ok);
      p_data_marks_in_order : assert (!out_valid_o || shown_marks == head_marks_q);
      p_data_history_in_order : assert (!out_valid_o || !delivered_q || history_marks == last_marks_q);
      p_data_nothing_saturated : assert (!saturated_valid || saturated_count == '0);
      c_bound_reached : cover (wait_q == WaitWidth'(Bound));
      c_full_stall : cover (in_valid_i && !in_ready_o && deliver);
      c_stall_with_beat_arriving : cover (enter && stall_request && !deliver && buffered_q == 2'd1);
      c_second_delivered : cover (deliver && shown_marks[1]);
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
  a_delivery_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy [* Bound] |=> !busy);
  a_ready_after_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_ready_i && live_q |=> in_ready_o);
  a_lanes_in_place :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> lanes_ok);
  a_marks_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> shown_marks == head_marks_q);
  a_history_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && delivered_q |-> history_marks == last_marks_q);
  a_nothing_saturated :
  assert property (@(posedge clk_i) disable iff (!rst_ni) saturated_valid |-> saturated_count == '0);
`endif
`endif

endmodule
