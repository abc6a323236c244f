// Functional cover points at the ports of the compensator
module cpr_cd_tb_cover #(
    parameter type beat_t = logic,
    parameter type apb_req_t = logic,
    parameter type apb_resp_t = logic,
    parameter int unsigned Samples = 96,
    parameter int unsigned Points = 128
) (
    input logic      clk_i,
    input logic      rst_ni,
    input logic      in_valid_i,
    input logic      in_ready_i,
    input beat_t     in_beat_i,
    input logic      out_valid_i,
    input logic      out_ready_i,
    input beat_t     out_beat_i,
    input apb_req_t  apb_req_i,
    input apb_resp_t apb_resp_i
);

  localparam int unsigned ResetSyncEdges = 3;
  localparam int unsigned LongGap = 3;
  localparam int signed CoefLimit = cpr_cd_pkg::CoefLimit;

  // Register offsets
  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrCommand = 12'h004;
  localparam logic [11:0] AddrChirp = 12'h008;
  localparam logic [11:0] AddrEdge = 12'h00c;
  localparam logic [11:0] AddrPowerWindow = 12'h010;
  localparam logic [11:0] AddrCoefIndex = 12'h020;
  localparam logic [11:0] AddrCoefData = 12'h024;
  localparam logic [11:0] AddrStatus = 12'h030;
  localparam logic [11:0] AddrBeatCount = 12'h034;
  localparam logic [11:0] AddrSatCount = 12'h038;
  localparam logic [11:0] AddrPowerX = 12'h040;
  localparam logic [11:0] AddrPowerY = 12'h044;
  localparam logic [11:0] AddrPowerCount = 12'h048;

  // Bits of COMMAND and STATUS
  localparam int unsigned BitApply = 0;
  localparam int unsigned BitGenerate = 1;
  localparam int unsigned BitClear = 2;
  localparam int unsigned BitBusy = 0;
  localparam int unsigned BitPending = 1;

  // Port state kept by the testbench
  int unsigned        released;
  int unsigned        idle;
  int unsigned        in_flight;
  logic               after_beat;
  logic               gap_stalled;
  logic        [ 7:0] coef_index;
  logic               coef_active;
  logic               last_busy;
  logic               last_pending;
  logic        [31:0] last_power_count;

  // Port events
  logic               running;
  logic               first_cycle;
  logic               accept;
  logic               deliver;
  logic               stall;
  logic               gap;
  logic               apb_done;
  logic               apb_write;
  logic               apb_read;
  logic               refused;
  logic        [11:0] apb_addr;
  logic               mapped;
  logic               read_only;
  logic               command_write;
  logic               apply_write;
  logic               generate_write;
  logic               clear_write;
  logic               coef_data;
  logic               coef_in_range;
  logic               coef_usable;
  logic               part_in_range;
  logic               status_read;
  logic               input_full_scale;
  logic               output_full_scale;

  assign running = rst_ni && released >= ResetSyncEdges;
  assign first_cycle = rst_ni && released == ResetSyncEdges;
  assign accept = running && in_valid_i && in_ready_i;
  assign deliver = running && out_valid_i && out_ready_i;
  assign stall = running && !in_ready_i;
  assign gap = running && in_ready_i && !in_valid_i;

  assign apb_done = running && apb_req_i.psel && apb_req_i.penable && apb_resp_i.pready;
  assign apb_write = apb_done && apb_req_i.pwrite;
  assign apb_read = apb_done && !apb_req_i.pwrite;
  assign refused = apb_done && apb_resp_i.pslverr;
  assign apb_addr = apb_req_i.paddr & 12'hffc;
  assign mapped = apb_addr inside {AddrId, AddrCommand, AddrChirp, AddrEdge, AddrPowerWindow,
                                   AddrCoefIndex, AddrCoefData, AddrStatus, AddrBeatCount,
                                   AddrSatCount, AddrPowerX, AddrPowerY, AddrPowerCount};
  assign read_only = apb_addr inside {AddrId, AddrStatus, AddrBeatCount, AddrSatCount, AddrPowerX,
                                      AddrPowerY, AddrPowerCount};

  // Commands as written, before the design decides on them
  assign command_write = apb_write && apb_addr == AddrCommand && apb_req_i.pstrb[0];
  assign apply_write = command_write && apb_req_i.pwdata[BitApply] && !apb_req_i.pwdata[BitGenerate];
  assign generate_write = command_write && apb_req_i.pwdata[BitGenerate] &&
      !apb_req_i.pwdata[BitApply];
  assign clear_write = command_write && apb_req_i.pwdata[BitClear];

  // Coefficient port, with COEF_INDEX followed from the accesses that were not refused
  assign coef_data = apb_done && apb_addr == AddrCoefData;
  assign coef_in_range = coef_index < Points;
  assign part_in_range = $signed(
      apb_req_i.pwdata[15:0]
  ) >= -CoefLimit && $signed(
      apb_req_i.pwdata[15:0]
  ) <= CoefLimit && $signed(
      apb_req_i.pwdata[31:16]
  ) >= -CoefLimit && $signed(
      apb_req_i.pwdata[31:16]
  ) <= CoefLimit;
  assign coef_usable = coef_data && coef_in_range && apb_req_i.pwrite && !coef_active &&
      apb_req_i.pstrb == 4'hf && part_in_range;
  assign status_read = apb_read && apb_addr == AddrStatus && !apb_resp_i.pslverr;

  function automatic logic full_scale(input cpr_pkg::cplx8_t value);
    return value.re == 8'h7f || value.re == 8'h80 || value.im == 8'h7f || value.im == 8'h80;
  endfunction

  always_comb begin
    input_full_scale  = 1'b0;
    output_full_scale = 1'b0;
    for (int s = 0; s < Samples; s++) begin
      input_full_scale |= full_scale(in_beat_i.x[s]) || full_scale(in_beat_i.y[s]);
      output_full_scale |= full_scale(out_beat_i.x[s]) || full_scale(out_beat_i.y[s]);
    end
  end

  // Sampled at the clock edge like the properties below, which keeps the beats in flight at a reset
  // visible to reset_mid_traffic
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

  // Register state as the reads and the accepted writes show it
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      coef_index <= '0;
      coef_active <= 1'b0;
      last_busy <= 1'b0;
      last_pending <= 1'b0;
      last_power_count <= '0;
    end else if (apb_done && !apb_resp_i.pslverr) begin
      if (apb_write && apb_addr == AddrCoefIndex) begin
        if (apb_req_i.pstrb[0]) coef_index <= apb_req_i.pwdata[7:0];
        if (apb_req_i.pstrb[2]) coef_active <= apb_req_i.pwdata[16];
      end
      if (coef_data) coef_index <= coef_index == Points - 1 ? '0 : coef_index + 1;
      if (status_read) begin
        last_busy <= apb_resp_i.prdata[BitBusy];
        last_pending <= apb_resp_i.prdata[BitPending];
      end
      if (apb_read && apb_addr == AddrPowerCount) last_power_count <= apb_resp_i.prdata;
    end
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
  cover property (@(posedge clk_i) disable iff (!rst_ni) stall && out_valid_i);
  stall_with_beat_waiting :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stall && in_valid_i);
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
  output_full_scale_part :
  cover property (@(posedge clk_i) disable iff (!rst_ni) deliver && output_full_scale);

  // APPLY and GENERATE
  apply_accepted :
  cover property (@(posedge clk_i) disable iff (!rst_ni) apply_write && !refused);
  apply_refused :
  cover property (@(posedge clk_i) disable iff (!rst_ni) apply_write && refused);
  apply_with_accepted_beat :
  cover property (@(posedge clk_i) disable iff (!rst_ni) apply_write && !refused && accept);
  apply_in_stopped_cycle :
  cover property (@(posedge clk_i) disable iff (!rst_ni) apply_write && !refused && stall);
  apply_with_input_idle :
  cover property (@(posedge clk_i) disable iff (!rst_ni) apply_write && !refused && gap);
  generate_accepted :
  cover property (@(posedge clk_i) disable iff (!rst_ni) generate_write && !refused);
  generate_refused :
  cover property (@(posedge clk_i) disable iff (!rst_ni) generate_write && refused);
  command_clear :
  cover property (@(posedge clk_i) disable iff (!rst_ni) clear_write && !refused);

  // Status as read
  pending_seen_high :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      status_read && apb_resp_i.prdata[BitPending]);
  pending_seen_falling :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      status_read && !apb_resp_i.prdata[BitPending] && last_pending);
  busy_seen_high :
  cover property (@(posedge clk_i) disable iff (!rst_ni) status_read && apb_resp_i.prdata[BitBusy]);
  busy_seen_falling :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      status_read && !apb_resp_i.prdata[BitBusy] && last_busy);

  // Coefficient port
  shadow_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) coef_data && apb_req_i.pwrite && !refused);
  active_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      coef_data && !apb_req_i.pwrite && coef_active && !refused);
  coef_index_wrap :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      coef_data && coef_index == Points - 1 && !refused);

  // Refused accesses by kind, told apart by address and write data
  error_unmapped_offset :
  cover property (@(posedge clk_i) disable iff (!rst_ni) refused && !mapped);
  error_read_only_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) refused && apb_write && read_only);
  error_command_both :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      refused && command_write && apb_req_i.pwdata[BitApply] && apb_req_i.pwdata[BitGenerate]);
  error_command_busy_or_pending :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      refused && (apply_write || generate_write));
  error_coef_index_range :
  cover property (@(posedge clk_i) disable iff (!rst_ni) refused && coef_data && !coef_in_range);
  error_coef_write_active :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      refused && coef_data && coef_in_range && apb_req_i.pwrite && coef_active);
  error_coef_write_strobe :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      refused && coef_data && coef_in_range && apb_req_i.pwrite && !coef_active &&
      apb_req_i.pstrb != 4'hf);
  error_coef_write_range :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      refused && coef_data && coef_in_range && apb_req_i.pwrite && !coef_active &&
      apb_req_i.pstrb == 4'hf && !part_in_range);
  error_coef_write_busy_or_pending :
  cover property (@(posedge clk_i) disable iff (!rst_ni) refused && coef_usable);
  error_coef_read_busy :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      refused && coef_data && coef_in_range && !apb_req_i.pwrite && !coef_active);

  // Register port and traffic
  apb_partial_strobe_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) apb_write && apb_req_i.pstrb != 4'hf);
  apb_with_accepted_beat :
  cover property (@(posedge clk_i) disable iff (!rst_ni) apb_done && accept);
  apb_in_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) apb_done && stall);
  apb_in_gap :
  cover property (@(posedge clk_i) disable iff (!rst_ni) apb_done && gap);

  // Monitors
  power_count_changed :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == AddrPowerCount && !apb_resp_i.pslverr &&
      apb_resp_i.prdata != last_power_count);
  sat_count_nonzero :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == AddrSatCount && !apb_resp_i.pslverr && apb_resp_i.prdata != '0);

  // Reset
  apb_first_cycle_after_reset :
  cover property (@(posedge clk_i) disable iff (!rst_ni) first_cycle && apb_done);
  beat_first_cycle_after_reset :
  cover property (@(posedge clk_i) disable iff (!rst_ni) first_cycle && accept);
  reset_mid_traffic :
  cover property (@(posedge clk_i) !rst_ni && in_flight > 0);
  reset_with_beat_waiting :
  cover property (@(posedge clk_i) running && out_valid_i && !out_ready_i ##1 !rst_ni);

  // Transfers offered across the fall of rst_ni, seen at the first edge after it
  beat_offered_across_reset_fall :
  cover property (@(posedge clk_i) running && in_valid_i ##1 !rst_ni && in_valid_i);
  apb_read_across_reset_fall :
  cover property (@(posedge clk_i)
      running ##1 !rst_ni && apb_req_i.psel && apb_req_i.penable && !apb_req_i.pwrite);
  apb_write_across_reset_fall :
  cover property (@(posedge clk_i)
      running ##1 !rst_ni && apb_req_i.psel && apb_req_i.penable && apb_req_i.pwrite);

endmodule
