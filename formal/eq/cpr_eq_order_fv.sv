// Stream skeleton of the equalizer, with its ingress, a delay standing in for the FIR and its output unit
`include "cpr_typedef.svh"
`include "cpr_eq_typedef.svh"

module cpr_eq_order_fv #(
    parameter int unsigned Lanes = 2,
    parameter int unsigned Taps = 3,
    parameter int unsigned FirStages = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic in_valid_i,
    input  logic out_ready_i,
    input  logic auto_restart_i,
    input  logic pick_first_i,
    input  logic pick_second_i,
    output logic in_ready_o,
    output logic out_valid_o
);

  import cpr_eq_pkg::*;

  localparam cpr_eq_cfg_t Cfg = '{lanes: Lanes, taps: Taps, k_update: 56};
  localparam int unsigned BeatSamples = 2 * Lanes;
  localparam int unsigned HistorySamples = Taps - 2;
  localparam int unsigned WindowSamples = BeatSamples + HistorySamples;
  localparam int unsigned Centre = (Taps - 1) / 2;
  localparam int unsigned StreamLatency = LatencyIngress + FirStages + LatencyOutput;

  // Beats held at most by the ingress register, the FIR stages, the output stage and the buffer
  localparam int unsigned Capacity = StreamLatency + 1;
  // Longest run of cycles with a beat in flight, out_ready_i high and nothing delivered. In such a run the
  // buffer is empty, so the pipeline advances, and a beat accepted just before it is shown in its last
  // cycle. A given beat may wait one cycle more, because the first cycle of its run can still be a stall.
  localparam int unsigned Bound = StreamLatency - 1;
  localparam int unsigned FirstBound = StreamLatency;
  localparam int unsigned WaitWidth = $clog2(FirstBound + 2);
  localparam int unsigned AgeWidth = $clog2(StreamLatency + 1);
  localparam int unsigned CountWidth = $clog2(Capacity + 1);

  `CPR_EQ_TYPEDEF_IN_BEAT(in_beat_t, Lanes)
  `CPR_EQ_TYPEDEF_OUT_BEAT(out_beat_t, Lanes)

  typedef logic [CountWidth-1:0] count_t;
  typedef cplx8_t [Lanes-1:0] lane_samples_t;
  typedef struct packed {
    lane_samples_t x;
    lane_samples_t y;
  } lanes_t;

  logic stall_q;
  logic advance;
  logic stall_request;

  in_beat_t in_beat;
  info_t ingress_info;
  cplx8_t [WindowSamples-1:0] ingress_x;
  cplx8_t [WindowSamples-1:0] ingress_y;
  lanes_t picked;
  lanes_t delayed;
  info_t [FirStages-1:0] fir_info_q;
  cplx_full_t [Lanes-1:0] fir_x;
  cplx_full_t [Lanes-1:0] fir_y;
  out_beat_t out_beat;

  logic accept;
  logic deliver;
  logic [1:0] marks;
  logic [1:0] shown_marks;
  logic [1:0] history_marks;
  logic lanes_ok;

  count_t in_count_q;
  count_t out_count_q;
  count_t in_flight;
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
    for (int s = 0; s < BeatSamples; s++) begin
      in_beat.x[s] = '{re: cpr_pkg::sample_t'(marks), im: cpr_pkg::sample_t'(s)};
      in_beat.y[s] = '{re: cpr_pkg::sample_t'(marks), im: cpr_pkg::sample_t'(BeatSamples + s)};
    end
  end

  // Registered stall of the top
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q <= 1'b1;
    end else begin
      stall_q <= stall_request;
    end
  end

  assign advance = !stall_q;

  cpr_eq_ingress #(
      .CFG(Cfg),
      .in_beat_t(in_beat_t)
  ) u_ingress (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .advance_i(advance),
      .in_valid_i(in_valid_i),
      .in_ready_o(in_ready_o),
      .in_beat_i(in_beat),
      .settings_i(SettingsReset),
      .auto_restart_i(auto_restart_i),
      .accept_o(),
      .accept_last_o(),
      .accept_report_o(),
      .window_o(),
      .started_o(),
      .beat_count_o(),
      .info_o(ingress_info),
      .x_o(ingress_x),
      .y_o(ingress_y)
  );

  // FIR with the centre spike on X and the oldest tap on Y, so that Y lane 0 reads the history
  always_comb begin
    for (int n = 0; n < Lanes; n++) begin
      picked.x[n] = ingress_x[2*n+Taps-1-Centre];
      picked.y[n] = ingress_y[2*n];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fir_info_q <= '0;
    end else if (advance) begin
      fir_info_q <= {fir_info_q[FirStages-2:0], ingress_info};
    end
  end

  cpr_pipe #(
      .Depth (FirStages),
      .data_t(lanes_t)
  ) u_fir (
      .clk_i(clk_i),
      .advance_i(advance),
      .data_i(picked),
      .data_o(delayed)
  );

  // Unity is 2^10 at the FIR output
  always_comb begin
    for (int n = 0; n < Lanes; n++) begin
      fir_x[n].re = full_t'(delayed.x[n].re) <<< TapFrac;
      fir_x[n].im = full_t'(delayed.x[n].im) <<< TapFrac;
      fir_y[n].re = full_t'(delayed.y[n].re) <<< TapFrac;
      fir_y[n].im = full_t'(delayed.y[n].im) <<< TapFrac;
    end
  end

  cpr_eq_output #(
      .CFG(Cfg),
      .out_beat_t(out_beat_t)
  ) u_output (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .advance_i(advance),
      .info_i(fir_info_q[FirStages-1]),
      .x_i(fir_x),
      .y_i(fir_y),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_beat_o(out_beat),
      .stall_request_o(stall_request)
  );

  assign deliver = out_valid_o && out_ready_i;

  // Shown beat, with its marks in each lane and the history in Y lane 0, which is zero for the first beat
  // after reset
  assign shown_marks = out_beat.x[0].re[1:0];
  assign history_marks = out_beat.y[0].re[1:0];

  always_comb begin
    lanes_ok = 1'b1;
    for (int n = 0; n < Lanes; n++) begin
      lanes_ok &= out_beat.x[n].re == cpr_pkg::sample_t'(shown_marks);
      lanes_ok &= out_beat.x[n].im == cpr_pkg::sample_t'(2 * n + 1 - Centre);
      if (2 * n >= HistorySamples) begin
        lanes_ok &= out_beat.y[n].re == cpr_pkg::sample_t'(shown_marks);
        lanes_ok &= out_beat.y[n].im == cpr_pkg::sample_t'(BeatSamples + 2 * n - HistorySamples);
      end else if (delivered_q) begin
        lanes_ok &= out_beat.y[n].re == cpr_pkg::sample_t'(history_marks);
        lanes_ok &= out_beat.y[n].im ==
            cpr_pkg::sample_t'(2 * BeatSamples - HistorySamples + 2 * n);
      end else begin
        lanes_ok &= out_beat.y[n] == '0;
      end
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

  // Beats accepted and delivered
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_count_q <= '0;
      out_count_q <= '0;
      delivered_q <= 1'b0;
      wait_q <= '0;
      ready_seen_q <= 1'b0;
    end else begin
      if (accept) begin
        in_count_q <= in_count_q + 1'b1;
      end
      if (deliver) begin
        out_count_q <= out_count_q + 1'b1;
        delivered_q <= 1'b1;
      end
      wait_q <= busy ? wait_q + 1'b1 : '0;
      ready_seen_q <= out_ready_i;
    end
  end

  assign in_flight = in_count_q - out_count_q;
  assign busy = in_flight != '0 && out_ready_i && !deliver;

  // Properties for the prover, in the one-expression form it takes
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
      p_lanes_in_place : assert (!out_valid_o || lanes_ok);
      p_first_once :
      assert (!first_shown || (first_sent_q && !first_got_q &&
                               first_age_q == AgeWidth'(StreamLatency)));
      p_first_due : assert (!first_due || out_valid_o);
      p_first_delivery_bound : assert (first_wait_q <= WaitWidth'(FirstBound));
      p_second_after_first :
      assert (!second_shown || (second_sent_q && !second_got_q && first_got_q));
      p_history_of_first :
      assert (!(out_valid_o && history_marks[0]) || (first_got_q && !after_got_q));
      p_history_after_first :
      assert (!(out_valid_o && first_got_q && !after_got_q) || history_marks[0]);
      p_count_in_flight_bounded : assert (in_flight <= count_t'(Capacity));
      p_count_nothing_from_nothing : assert (!out_valid_o || in_flight != '0);
      p_count_delivery_bound : assert (wait_q <= WaitWidth'(Bound));
      p_ready_after_ready : assert (!ready_seen_q || in_ready_o);
      c_bound_reached : cover (wait_q == WaitWidth'(Bound));
      c_first_bound_reached : cover (first_wait_q == WaitWidth'(FirstBound));
      c_full_stall : cover (in_valid_i && !in_ready_o && deliver);
      c_second_delivered : cover (second_shown && out_ready_i && delivered_q);
      c_history_delivered : cover (deliver && history_marks[0]);
    end
  end
`endif

  // Assertions
`ifndef SYNTHESIS
`ifndef FORMAL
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
  a_count_in_flight_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_flight <= count_t'(Capacity));
  a_count_nothing_from_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> in_flight != '0);
  a_count_delivery_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy [* Bound] |=> !busy);
  a_ready_after_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_ready_i |=> in_ready_o);
`endif
`endif

endmodule
