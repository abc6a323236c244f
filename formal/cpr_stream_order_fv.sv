// Stream skeleton of ingress register, delay and output buffer, for the order and progress proofs
`include "cpr_typedef.svh"

module cpr_stream_order_fv #(
    parameter int unsigned Lanes = 4,
    parameter int unsigned Depth = 3
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             in_valid_i,
    input  logic [Lanes-1:0] frame_start_i,
    input  logic             out_ready_i,
    output logic             in_ready_o,
    output logic             out_valid_o
);

  import cpr_pkg::*;

  localparam cpr_cfg_t Cfg = '{lanes: Lanes, d_max: 16, gap_slack: 2, k_delay: 18};

  // Beats held at most by the ingress register, the delay and the buffer
  localparam int unsigned Capacity = Depth + 3;
  localparam int unsigned SequenceWidth = 4;
  // Longest run of cycles with a beat in flight, out_ready_i high and nothing delivered
  localparam int unsigned Bound = Depth + 1;
  localparam int unsigned WaitWidth = $clog2(Bound + 2);

  `CPR_TYPEDEF_IN_BEAT(in_beat_t, Lanes)
  `CPR_TYPEDEF_INFO(info_t, Lanes)

  typedef cplx8_t [Lanes-1:0] sample_beat_t;
  typedef struct packed {
    sample_beat_t x;
    sample_beat_t y;
  } pair_t;

  typedef logic [SequenceWidth-1:0] sequence_t;

  logic stall_q;
  logic advance;
  logic full_next;

  sequence_t in_count_q;
  sequence_t out_count_q;
  sequence_t in_flight;
  in_beat_t in_beat;

  info_t ingress_info;
  pair_t ingress_pair;
  logic [Depth-1:0] valid_q;
  pair_t delay_pair;
  logic push;
  logic push_ready;
  pair_t out_pair;
  logic deliver;

  logic busy;
  logic [WaitWidth-1:0] wait_q;
  logic ready_seen_q;
  logic beat_ok;

  // Source, tagged with the sequence number of the beat and the index of each lane
  always_comb begin
    in_beat.frame_start = frame_start_i;
    for (int k = 0; k < Lanes; k++) begin
      in_beat.x[k] = '{re: sample_t'(in_count_q), im: sample_t'(k)};
      in_beat.y[k] = '{re: ~sample_t'(in_count_q), im: sample_t'(Lanes + k)};
    end
  end

  // Registered stall of the top level
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q <= 1'b1;
    end else begin
      stall_q <= full_next;
    end
  end

  assign advance = !stall_q;

  cpr_ingress #(
      .CFG(Cfg),
      .in_beat_t(in_beat_t),
      .info_t(info_t)
  ) u_ingress (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .advance_i(advance),
      .in_valid_i(in_valid_i),
      .in_ready_o(in_ready_o),
      .in_beat_i(in_beat),
      .settings_i(SettingsReset),
      .apply_request_i(1'b0),
      .apply_tagged_o(),
      .restart_request_i(1'b0),
      .restart_tagged_o(),
      .sync_o(),
      .info_o(ingress_info),
      .x_o(ingress_pair.x),
      .y_o(ingress_pair.y)
  );

  // Delay, valid reset like every unit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (advance) begin
      valid_q <= {valid_q[Depth-2:0], ingress_info.valid};
    end
  end

  cpr_pipe #(
      .Depth (Depth),
      .data_t(pair_t)
  ) u_delay (
      .clk_i(clk_i),
      .advance_i(advance),
      .data_i(ingress_pair),
      .data_o(delay_pair)
  );

  // Output buffer
  assign push = advance && valid_q[Depth-1];

  cpr_skid #(
      .entry_t(pair_t)
  ) u_skid (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(push),
      .in_ready_o(push_ready),
      .in_entry_i(delay_pair),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_entry_o(out_pair),
      .full_next_o(full_next)
  );

  assign deliver = out_valid_o && out_ready_i;

  // Beats accepted and delivered
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_count_q  <= '0;
      out_count_q <= '0;
    end else begin
      if (in_valid_i && in_ready_o) begin
        in_count_q <= in_count_q + 1'b1;
      end
      if (deliver) begin
        out_count_q <= out_count_q + 1'b1;
      end
    end
  end

  assign in_flight = in_count_q - out_count_q;

  // Delivered beat against its expected number and lanes
  always_comb begin
    beat_ok = 1'b1;
    for (int k = 0; k < Lanes; k++) begin
      beat_ok &= out_pair.x[k].re == sample_t'(out_count_q);
      beat_ok &= out_pair.x[k].im == sample_t'(k);
      beat_ok &= out_pair.y[k].re == ~sample_t'(out_count_q);
      beat_ok &= out_pair.y[k].im == sample_t'(Lanes + k);
    end
  end

  // Progress monitors
  assign busy = in_flight != '0 && out_ready_i && !deliver;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
      ready_seen_q <= 1'b0;
    end else begin
      wait_q <= busy ? wait_q + 1'b1 : '0;
      ready_seen_q <= out_ready_i;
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
  end

  always_comb begin
    if (rst_ni) begin
      p_order : assert (!deliver || beat_ok);
      p_in_flight_bounded : assert (in_flight <= sequence_t'(Capacity));
      p_nothing_from_nothing : assert (!out_valid_o || in_flight != '0);
      p_push_taken : assert (!push || push_ready);
      p_ready_after_ready : assert (!ready_seen_q || in_ready_o);
      p_delivery_bound : assert (wait_q <= WaitWidth'(Bound));
      c_bound_reached : cover (wait_q == WaitWidth'(Bound));
      c_full_stall : cover (in_valid_i && !in_ready_o && deliver);
    end
  end
`endif

  // Assertions
`ifndef SYNTHESIS
`ifndef FORMAL
  initial begin
    assert (Capacity < 2 ** SequenceWidth);
  end

  a_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) deliver |-> beat_ok);
  a_in_flight_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_flight <= sequence_t'(Capacity));
  a_nothing_from_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> in_flight != '0);
  a_push_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> push_ready);
  a_ready_after_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_ready_i |=> in_ready_o);
  a_delivery_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy [* Bound] |=> !busy);
`endif
`endif

endmodule
