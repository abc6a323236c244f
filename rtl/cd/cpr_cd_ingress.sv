// The ingress registers each accepted beat behind the last P samples of the previous accepted beat, which
// makes the N-sample overlap-save block of each polarization. The history is a plain data register, and we
// read it as zero until the first beat after reset is accepted. We also count the accepted beats and put the
// APPLY tag of the cycle into the slot's sideband, on a beat or on a bubble.
module cpr_cd_ingress #(
    parameter cpr_cd_pkg::cpr_cd_cfg_t CFG = cpr_cd_pkg::CPR_CD_CFG_DEFAULT,
    parameter type beat_t = cpr_cd_beat_pkg::beat_t
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            advance_i,
    input  logic                                            in_valid_i,
    output logic                                            in_ready_o,
    input  beat_t                                           in_beat_i,
    input  logic                                            apply_tag_i,
    output logic                                            accept_o,
    output logic                                            started_o,
    output logic               [cpr_cd_pkg::CountWidth-1:0] beat_count_o,
    output cpr_cd_pkg::info_t                               info_o,
    output cpr_cd_pkg::cplx8_t [            CFG.points-1:0] block_x_o,
    output cpr_cd_pkg::cplx8_t [            CFG.points-1:0] block_y_o
);

  import cpr_cd_pkg::*;

  localparam int unsigned Samples = CFG.samples;
  localparam int unsigned Points = CFG.points;
  localparam int unsigned History = CFG.history;

  typedef cplx8_t [History-1:0] history_t;
  typedef struct packed {
    cplx8_t [Points-1:0] y;
    cplx8_t [Points-1:0] x;
  } blocks_t;

  logic accept;
  logic started_q;
  logic [CountWidth-1:0] beat_count_q;
  info_t info_q;

  history_t history_x_q;
  history_t history_y_q;
  history_t history_x;
  history_t history_y;
  blocks_t blocks;
  blocks_t blocks_q;

  // Handshake
  assign in_ready_o = advance_i;
  assign accept = in_valid_i && advance_i;
  assign accept_o = accept;

  // Beat count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      beat_count_q <= '0;
    end else if (accept) begin
      started_q <= 1'b1;
      beat_count_q <= beat_count_q + 1'b1;
    end
  end

  assign started_o = started_q;
  assign beat_count_o = beat_count_q;

  // Sideband
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      info_q <= '0;
    end else if (advance_i) begin
      info_q <= '{valid: in_valid_i, apply: apply_tag_i};
    end
  end

  assign info_o = info_q;

  // Sample history
  // We mask the history with started_q, which is set once it holds a beat, instead of resetting it. This
  // keeps 2P samples of reset flip-flops out of the data path.
  always_ff @(posedge clk_i) begin
    if (accept) begin
      history_x_q <= in_beat_i.x[Samples-1-:History];
      history_y_q <= in_beat_i.y[Samples-1-:History];
    end
  end

  assign history_x = started_q ? history_x_q : '0;
  assign history_y = started_q ? history_y_q : '0;

  // Block register
  assign blocks.x  = {in_beat_i.x, history_x};
  assign blocks.y  = {in_beat_i.y, history_y};

  cpr_pipe #(
      .Depth (LatencyIngress),
      .data_t(blocks_t)
  ) u_blocks (
      .clk_i(clk_i),
      .advance_i(advance_i),
      .data_i(blocks),
      .data_o(blocks_q)
  );

  assign block_x_o = blocks_q.x;
  assign block_y_o = blocks_q.y;

  // Assertions
`ifndef SYNTHESIS
  // The disable terms read the reset as a plain signal, which Verilator takes for a synchronous use
  // verilator lint_off SYNCASYNCNET
  // No disable, because this checks reset itself. It starts at the edge after one in reset, because a
  // two-state simulation that starts the synchronizer low gives the flip-flops behind it no reset edge.
  a_no_accept_in_reset :
  assert property (@(posedge clk_i) !rst_ni |=> !in_ready_o && !accept_o);

  a_ready_is_advance :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_ready_o == advance_i);
  a_accept_is_handshake :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept_o == (in_valid_i && in_ready_o));
  a_info_follows_input :
  assert property (@(posedge clk_i) disable iff (!rst_ni) advance_i |=> info_o.valid == $past(
      in_valid_i
  ) && info_o.apply == $past(
      apply_tag_i
  ));
  a_info_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !advance_i |=> $stable(info_o));
  a_started_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) started_o |=> started_o);
  a_started_at_accept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !started_o && !accept |=> !started_o);
  a_beat_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept |=> started_o && beat_count_o == $past(
      beat_count_o
  ) + 1'b1);
  a_beat_count_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !accept |=> $stable(beat_count_o));
  a_history_from_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |=> history_x_q == $past(
      in_beat_i.x[Samples-1-:History]
  ) && history_y_q == $past(
      in_beat_i.y[Samples-1-:History]
  ));
  a_history_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) started_o && !accept |=> $stable(
      history_x_q
  ) && $stable(
      history_y_q
  ));
  a_history_zero_after_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept && !started_o |=> block_x_o[History-1:0] == '0 && block_y_o[History-1:0] == '0);
  a_block_holds_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept |=> block_x_o[Points-1-:Samples] == $past(
      in_beat_i.x
  ) && block_y_o[Points-1-:Samples] == $past(
      in_beat_i.y
  ));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
