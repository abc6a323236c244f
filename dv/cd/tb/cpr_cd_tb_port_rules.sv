// Port rules of the compensator, with a slot model of the pipeline and the output buffer
module cpr_cd_tb_port_rules #(
    parameter type beat_t = logic,
    parameter type apb_req_t = logic,
    parameter type apb_resp_t = logic,
    parameter int unsigned Latency = 17
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                start_i,
    input  logic                in_valid_i,
    input  logic                in_ready_i,
    input  logic                out_valid_i,
    input  logic                out_ready_i,
    input  beat_t               out_beat_i,
    input  apb_req_t            apb_req_i,
    input  apb_resp_t           apb_resp_i,
    output logic                failed_o,
    output cpr_tb_pkg::reason_t reason_o
);

  import cpr_tb_pkg::*;

  localparam int unsigned ResetSyncEdges = 3;
  localparam int unsigned BufferEntries = 2;

  // Edges since the release of rst_ni, up to the synchronizer's three
  int unsigned               released;
  logic                      running;

  // Slot model. Stage k holds the slot that has completed k advancing cycles, and the slot leaving the
  // last stage enters the output buffer.
  logic        [Latency-1:1] stages;
  int unsigned               held;
  logic                      access_phase;

  // In a two-state run from a random state, a flip-flop reset by the synchronizer's output sees no falling
  // edge when that output starts low, and holds its random value until the first clock edge. We leave
  // that first edge of the power-on reset unchecked, because silicon resets at the level.
  logic                      past_first_edge;

  initial begin
    past_first_edge = 1'b0;
    failed_o = 1'b0;
    reason_o = '0;
  end

  function automatic void fail(input string text);
    if (!failed_o) begin
      $display("port rules: %s", text);
      reason_o = to_reason(text);
      failed_o = 1'b1;
    end
  endfunction

  assign running = rst_ni === 1'b1 && released >= ResetSyncEdges;
  assign access_phase = apb_req_i.psel === 1'b1 && apb_req_i.penable === 1'b1;

  always @(posedge clk_i) begin
    if (start_i) past_first_edge <= 1'b1;
    if (start_i) begin
      if (rst_ni !== 1'b1) begin
        released = 0;
        stages = '0;
        held = 0;
      end else begin
        if (running) begin
          bit advance;
          bit entering;
          bit deliver;
          advance = held < BufferEntries;
          if (in_ready_i === 1'b1 && !advance) begin
            fail("in_ready_o high after a cycle that ended with two beats in the output buffer");
          end else if (in_ready_i !== 1'b1 && advance) begin
            fail($sformatf("pipeline stopped with %0d beats in the output buffer", held));
          end else if (out_valid_i !== (held > 0)) begin
            fail($sformatf(
                 "out_valid_o %b with %0d beats due in the output buffer, at a latency of %0d",
                 out_valid_i,
                 held,
                 Latency
                 ));
          end
          deliver  = out_valid_i === 1'b1 && out_ready_i === 1'b1;
          entering = 1'b0;
          if (advance) begin
            entering = stages[Latency-1];
            stages   = {stages[Latency-2:1], in_valid_i === 1'b1 && in_ready_i === 1'b1};
          end
          held = held + entering - deliver;
        end
        if (released < ResetSyncEdges) released++;
      end
    end
  end

  // Reset at the ports
  logic quiet;
  assign quiet = in_ready_i === 1'b0 && out_valid_i === 1'b0 && apb_resp_i.pready === 1'b0;

  reset_outputs_low :
  assert property (@(posedge clk_i) past_first_edge && rst_ni !== 1'b1 |-> quiet)
  else fail("in_ready_o, out_valid_o or PREADY not low in reset");

  // The gates behind rst_ni clear the whole APB response, also under an access held by the reset
  reset_apb_response_cleared :
  assert property (@(posedge clk_i) past_first_edge && rst_ni !== 1'b1 |-> apb_resp_i === '0)
  else fail("APB response not all low in reset");

  // The synchronizer holds the ready outputs low for three edges after the release
  release_after_three_edges :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) start_i && $rose(
      rst_ni
  ) |-> quiet ##1 quiet ##1 quiet ##1 in_ready_i && apb_resp_i.pready)
  else fail("ready outputs not low for the three edges after release, or not high after them");

  // Output handshake
  out_valid_held :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      out_valid_i && !out_ready_i |=> out_valid_i)
  else fail("out_valid_o fell before the beat was delivered");

  out_beat_stable :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      out_valid_i && !out_ready_i |=> $stable(
      out_beat_i
  ))
  else fail("out_beat_o changed while waiting for out_ready_i");

  out_beat_known :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) out_valid_i |-> !$isunknown(
      out_beat_i
  ))
  else fail("out_beat_o unknown while valid");

  // A stopped pipeline whose output is not taken stays stopped. The source relies on this to aim
  // register accesses at stall cycles.
  stall_kept_without_delivery :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      running && !in_ready_i && !(out_valid_i && out_ready_i) |=> !in_ready_i)
  else fail("in_ready_o rose after a stopped cycle without a delivery");

  // Unknown control outputs after reset point to a control register without a reset, because the
  // flip-flops may start at X as they do in a gate-level run
  control_outputs_known :
  assert property (@(posedge clk_i) start_i && rst_ni === 1'b1 |-> !$isunknown(
      {in_ready_i, out_valid_i, apb_resp_i.pready}
  ))
  else fail("in_ready_o, out_valid_o or PREADY unknown after reset");

  // Register port
  pready_in_access :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      running && access_phase |-> apb_resp_i.pready === 1'b1)
  else fail("PREADY low in an access phase outside reset");

  pslverr_in_access_only :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      start_i && !access_phase |-> apb_resp_i.pslverr === 1'b0)
  else fail("PSLVERR high outside an access phase");

  response_known :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      access_phase && apb_resp_i.pready === 1'b1 |-> !$isunknown(
      apb_resp_i.pslverr
  ) && (apb_req_i.pwrite || !$isunknown(
      apb_resp_i.prdata
  )))
  else fail("PSLVERR or PRDATA unknown at the end of an access");

endmodule
