// Functional cover points at the ports of the equalizer
module cpr_eq_tb_cover #(
    parameter type in_beat_t = logic,
    parameter type out_beat_t = logic,
    parameter type apb_req_t = logic,
    parameter type apb_resp_t = logic,
    parameter int unsigned Lanes = 48,
    parameter int unsigned KUpdate = 56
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
  localparam int unsigned LongGap = 3;
  localparam int unsigned FirstWindow = 64;
  localparam int unsigned CountLimit = FirstWindow + KUpdate + 1;
  localparam int unsigned InSamples = 2 * Lanes;
  localparam int unsigned WindowLogBase = 6;
  localparam int unsigned GlogLimit = 4;

  // Register offsets
  localparam logic [11:0] AddrCtrl = 12'h004;
  localparam logic [11:0] AddrCommand = 12'h008;
  localparam logic [11:0] AddrWindow = 12'h018;
  localparam logic [11:0] AddrCentre = 12'h034;
  localparam logic [11:0] AddrTapIndex = 12'h040;
  localparam logic [11:0] AddrTapRe = 12'h044;
  localparam logic [11:0] AddrTapIm = 12'h048;
  localparam logic [11:0] AddrStatus = 12'h050;

  // Port state kept by the testbench
  int unsigned        released;
  int unsigned        idle;
  int unsigned        in_flight;
  int unsigned        beats;
  logic               after_beat;
  logic               gap_stalled;
  logic               apb_held;

  // Windows as the port shows them, with G and FREEZE as written and taken at the first beat of a window
  logic        [ 2:0] glog_q;
  logic               freeze_q;
  int unsigned        window_length;
  int unsigned        window_position;
  logic               window_frozen;
  logic               past_first_window;
  logic               pending;

  // Port events
  logic               running;
  logic               first_cycle;
  logic               accept;
  logic               deliver;
  logic               apb_done;
  logic               apb_write;
  logic        [11:0] apb_addr;
  logic               tap_access;
  logic               input_full_scale;
  logic               output_full_scale;
  logic               apb_read;
  logic               stall;
  logic               gap;
  logic               settings_access;
  logic               tap_reset_write;
  logic        [ 2:0] glog_now;
  logic               freeze_now;
  int unsigned        length_now;
  logic               first_beat;
  logic               last_beat;
  logic               report_beat;

  assign running = rst_ni && released >= ResetSyncEdges;
  assign first_cycle = rst_ni && released == ResetSyncEdges;
  assign accept = running && in_valid_i && in_ready_i;
  assign deliver = running && out_valid_i && out_ready_i;
  assign apb_done = apb_req_i.psel && apb_req_i.penable && apb_resp_i.pready;
  assign apb_write = apb_done && apb_req_i.pwrite;
  assign apb_addr = apb_req_i.paddr & 12'hffc;
  assign tap_access = apb_addr == AddrTapRe || apb_addr == AddrTapIm;
  assign apb_read = apb_done && !apb_req_i.pwrite;
  assign stall = running && !in_ready_i;
  assign gap = running && in_ready_i && !in_valid_i;
  assign settings_access = apb_addr >= AddrCtrl && apb_addr <= AddrCentre && apb_addr != AddrCommand;
  assign tap_reset_write = apb_write && apb_addr == AddrCommand && apb_req_i.pstrb[0] &&
      apb_req_i.pwdata[0];

  // A write that completes with a window's first beat counts before it
  assign glog_now = apb_write && apb_addr == AddrWindow && apb_req_i.pstrb[0] ?
      apb_req_i.pwdata[2:0] : glog_q;
  assign freeze_now = apb_write && apb_addr == AddrCtrl && apb_req_i.pstrb[0] ?
      apb_req_i.pwdata[3] : freeze_q;
  assign length_now = window_position != 0 ? window_length :
      1 << (WindowLogBase + (glog_now > GlogLimit ? GlogLimit : glog_now));
  assign first_beat = accept && window_position == 0;
  assign last_beat = accept && window_position == length_now - 1;
  assign report_beat = accept && past_first_window && window_position == KUpdate;

  function automatic logic full_scale(input cpr_pkg::cplx8_t value);
    return value.re == 8'h7f || value.re == 8'h80 || value.im == 8'h7f || value.im == 8'h80;
  endfunction

  always_comb begin
    input_full_scale = 1'b0;
    for (int s = 0; s < InSamples; s++) begin
      input_full_scale |= full_scale(in_beat_i.x[s]) || full_scale(in_beat_i.y[s]);
    end
    output_full_scale = 1'b0;
    for (int n = 0; n < Lanes; n++) begin
      output_full_scale |= full_scale(out_beat_i.x[n]) || full_scale(out_beat_i.y[n]);
    end
  end

  // Sampled at the clock edge like the properties below, which keeps the beats in flight at a reset
  // visible to reset_mid_traffic
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      released <= 0;
      idle <= 0;
      in_flight <= 0;
      beats <= 0;
      after_beat <= 1'b0;
      gap_stalled <= 1'b0;
    end else begin
      if (released <= ResetSyncEdges) released <= released + 1;
      in_flight <= in_flight + accept - deliver;
      if (accept && beats < CountLimit) beats <= beats + 1;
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

  // Pending spans of windows that were not frozen, from the last beat to the report beat
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      glog_q <= '0;
      freeze_q <= 1'b0;
      window_length <= FirstWindow;
      window_position <= 0;
      window_frozen <= 1'b0;
      past_first_window <= 1'b0;
      pending <= 1'b0;
    end else begin
      glog_q   <= glog_now;
      freeze_q <= freeze_now;
      if (accept) begin
        if (window_position == 0) begin
          window_length <= length_now;
          window_frozen <= freeze_now;
        end
        if (report_beat) pending <= 1'b0;
        if (last_beat) begin
          pending <= !window_frozen;
          past_first_window <= 1'b1;
          window_position <= 0;
        end else begin
          window_position <= window_position + 1;
        end
      end
    end
  end

  // An access is held when its access phase meets PREADY low while the equalizer is in reset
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
  idle_gap_3_or_more :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && after_beat && idle >= LongGap);

  // Stalls and backpressure
  backpressure_while_valid :
  cover property (@(posedge clk_i) disable iff (!rst_ni) running && out_valid_i && !out_ready_i);
  output_buffer_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) running && !in_ready_i && out_valid_i);
  stall_with_beat_waiting :
  cover property (@(posedge clk_i) disable iff (!rst_ni) running && in_valid_i && !in_ready_i);
  stall_in_input_gap :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && after_beat && gap_stalled);
  sink_waits_for_valid :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      running && !out_valid_i && !out_ready_i ##1 out_valid_i && !out_ready_i);

  // Sample values
  input_all_zero_beat :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && in_beat_i == '0);
  input_full_scale_sample :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && input_full_scale);
  output_full_scale_symbol :
  cover property (@(posedge clk_i) disable iff (!rst_ni) deliver && output_full_scale);

  // Stream length since reset, in accepted beats
  first_window_accepted :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && beats == FirstWindow - 1);
  first_report_beat_accepted :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && beats == FirstWindow + KUpdate);

  // Register port
  apb_write_access :
  cover property (@(posedge clk_i) disable iff (!rst_ni) apb_write);
  apb_read_access :
  cover property (@(posedge clk_i) disable iff (!rst_ni) apb_done && !apb_req_i.pwrite);
  apb_slave_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) apb_done && apb_resp_i.pslverr);
  apb_partial_strobe_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) apb_write && apb_req_i.pstrb != 4'hf);
  apb_with_accepted_beat :
  cover property (@(posedge clk_i) disable iff (!rst_ni) apb_done && accept);
  apb_write_with_accepted_beat :
  cover property (@(posedge clk_i) disable iff (!rst_ni) apb_write && accept);
  apb_read_with_accepted_beat :
  cover property (@(posedge clk_i) disable iff (!rst_ni) apb_read && accept);
  apb_write_in_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) apb_write && stall);
  apb_read_in_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) apb_read && stall);
  apb_with_held_beat :
  cover property (@(posedge clk_i) disable iff (!rst_ni) apb_done && stall && in_valid_i);
  apb_write_in_gap :
  cover property (@(posedge clk_i) disable iff (!rst_ni) apb_write && gap);
  apb_read_in_gap :
  cover property (@(posedge clk_i) disable iff (!rst_ni) apb_read && gap);

  // Accesses with a window's first, last or report beat
  settings_write_with_first_beat :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_write && settings_access && !apb_resp_i.pslverr && first_beat && past_first_window);
  apb_with_window_last_beat :
  cover property (@(posedge clk_i) disable iff (!rst_ni) apb_done && last_beat);
  apb_with_report_beat :
  cover property (@(posedge clk_i) disable iff (!rst_ni) apb_done && report_beat);

  // Commands and settings
  command_tap_reset :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_write && apb_addr == AddrCommand && apb_req_i.pstrb[0] && apb_req_i.pwdata[0]);
  command_clear :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_write && apb_addr == AddrCommand && apb_req_i.pstrb[0] && apb_req_i.pwdata[1]);
  command_tap_reset_with_beat :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tap_reset_write && accept);
  tap_reset_pending_in_traffic :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      tap_reset_write && pending && (accept || stall));
  tap_reset_with_report_beat :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tap_reset_write && report_beat);
  tap_reset_with_window_last_beat :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tap_reset_write && last_beat);
  ctrl_mode_cma :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_write && apb_addr == AddrCtrl && apb_req_i.pstrb[0] && apb_req_i.pwdata[1:0] == 2'd0);
  ctrl_mode_dd :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_write && apb_addr == AddrCtrl && apb_req_i.pstrb[0] && apb_req_i.pwdata[1:0] == 2'd1);
  ctrl_mode_auto :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_write && apb_addr == AddrCtrl && apb_req_i.pstrb[0] && apb_req_i.pwdata[1:0] == 2'd2);
  ctrl_mode_3 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_write && apb_addr == AddrCtrl && apb_req_i.pstrb[0] && apb_req_i.pwdata[1:0] == 2'd3);
  ctrl_qam16 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_write && apb_addr == AddrCtrl && apb_req_i.pstrb[0] && apb_req_i.pwdata[2]);
  ctrl_freeze :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_write && apb_addr == AddrCtrl && apb_req_i.pstrb[0] && apb_req_i.pwdata[3]);
  window_longer_than_64 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_write && apb_addr == AddrWindow && apb_req_i.pstrb[0] && apb_req_i.pwdata[2:0] != 3'd0);

  // Tap port and status
  tap_index_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) apb_write && apb_addr == AddrTapIndex);
  tap_write_accepted :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_write && tap_access && !apb_resp_i.pslverr);
  tap_write_accepted_with_beat :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_write && tap_access && !apb_resp_i.pslverr && accept && beats > 0);
  tap_write_refused :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_write && tap_access && apb_resp_i.pslverr);
  tap_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_done && !apb_req_i.pwrite && tap_access && !apb_resp_i.pslverr);
  status_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_done && !apb_req_i.pwrite && apb_addr == AddrStatus);

  // Reset
  apb_first_cycle_after_reset :
  cover property (@(posedge clk_i) disable iff (!rst_ni) first_cycle && apb_done);
  apb_held_through_reset :
  cover property (@(posedge clk_i) disable iff (!rst_ni) apb_done && apb_held);
  beat_first_cycle_after_reset :
  cover property (@(posedge clk_i) disable iff (!rst_ni) first_cycle && accept);
  reset_mid_traffic :
  cover property (@(posedge clk_i) !rst_ni && in_flight > 0);
  reset_with_beat_waiting :
  cover property (@(posedge clk_i) running && out_valid_i && !out_ready_i ##1 !rst_ni);

  // Transfers offered at the first edge after the fall of rst_ni. An access phase there began at or
  // before the edge of the fall, because PREADY is high outside reset.
  beat_offered_at_reset_fall :
  cover property (@(posedge clk_i) rst_ni ##1 !rst_ni && in_valid_i);
  apb_read_at_reset_fall :
  cover property (@(posedge clk_i)
      rst_ni ##1 !rst_ni && apb_req_i.psel && apb_req_i.penable && !apb_req_i.pwrite);
  apb_write_at_reset_fall :
  cover property (@(posedge clk_i)
      rst_ni ##1 !rst_ni && apb_req_i.psel && apb_req_i.penable && apb_req_i.pwrite);

endmodule
