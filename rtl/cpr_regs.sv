// APB4 register file with shadow settings, the APPLY and RESTART handshakes and the monitor readout
//
// Software writes the shadow registers, which drive the settings of every unit directly, and each unit
// loads its own copy when the beat tagged by ingress reaches it. Shadow writes are refused while an APPLY is
// pending, so the shadow set cannot change under a unit that has not switched yet. RESTART is a second
// request to ingress with its own pending bit, and CLEAR and MSPE_WINDOW writes reach the monitors as
// one-cycle pulses.
module cpr_regs #(
    parameter cpr_pkg::cpr_cfg_t CFG = cpr_pkg::CPR_CFG_DEFAULT,
    parameter type apb_req_t = cpr_beat_pkg::apb_req_t,
    parameter type apb_resp_t = cpr_beat_pkg::apb_resp_t
) (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  apb_req_t                                            apb_req_i,
    output apb_resp_t                                           apb_resp_o,
    output cpr_pkg::settings_t                                  settings_o,
    output cpr_pkg::coef_t     [                 CFG.lanes-1:0] beta_o,
    output logic                                                apply_request_o,
    input  logic                                                apply_tagged_i,
    input  logic                                                apply_done_i,
    input  logic                                                sync_i,
    input  logic                                                signal_i,
    output logic                                                restart_request_o,
    input  logic                                                restart_tagged_i,
    input  logic signed        [       cpr_pkg::DeltaWidth-1:0] delta_i,
    output logic                                                monitor_clear_o,
    output logic               [      cpr_pkg::WindowWidth-1:0] mspe_window_o,
    output logic                                                mspe_window_write_o,
    input  logic               [cpr_pkg::MonitorCountWidth-1:0] slip_count_i,
    input  logic               [cpr_pkg::MonitorCountWidth-1:0] pilot_error_count_i,
    input  logic               [        cpr_pkg::MspeWidth-1:0] mspe_num_i,
    input  logic               [        cpr_pkg::MspeWidth-1:0] mspe_den_i,
    input  logic               [cpr_pkg::MonitorCountWidth-1:0] mspe_pilots_i
);

  import cpr_pkg::*;

  localparam int unsigned Lanes = CFG.lanes;
  localparam int unsigned WordWidth = ApbAddrWidth - 2;
  localparam int unsigned IndexWidth = $clog2(PilotTableDepth);
  localparam logic [31:0] IdValue = 32'h4350_5210;

  typedef logic [WordWidth-1:0] word_t;

  // Word offsets
  localparam word_t WordId = word_t'('h000 >> 2);
  localparam word_t WordCtrl = word_t'('h004 >> 2);
  localparam word_t WordStatus = word_t'('h008 >> 2);
  localparam word_t WordMode = word_t'('h010 >> 2);
  localparam word_t WordEst = word_t'('h014 >> 2);
  localparam word_t WordDelta = word_t'('h018 >> 2);
  localparam word_t WordFreq = word_t'('h01c >> 2);
  localparam word_t WordRingInner = word_t'('h020 >> 2);
  localparam word_t WordRingOuter = word_t'('h024 >> 2);
  localparam word_t WordQam = word_t'('h028 >> 2);
  localparam word_t WordSignal = word_t'('h02c >> 2);
  localparam word_t WordMspeWindow = word_t'('h030 >> 2);
  localparam word_t WordSlipCount = word_t'('h040 >> 2);
  localparam word_t WordPilotErrors = word_t'('h044 >> 2);
  localparam word_t WordMspeNum = word_t'('h048 >> 2);
  localparam word_t WordMspeDen = word_t'('h04c >> 2);
  localparam word_t WordMspePilots = word_t'('h050 >> 2);
  localparam word_t WordDeltaNow = word_t'('h054 >> 2);
  localparam word_t WordBeta = word_t'('h100 >> 2);
  localparam word_t WordPilot = word_t'('h200 >> 2);

  // Field positions
  localparam int unsigned CtrlApply = 0;
  localparam int unsigned CtrlCancel = 1;
  localparam int unsigned CtrlRestart = 2;
  localparam int unsigned CtrlClear = 3;
  localparam int unsigned StatusSync = 0;
  localparam int unsigned StatusPending = 1;
  localparam int unsigned StatusTagged = 2;
  localparam int unsigned StatusSignal = 3;
  localparam int unsigned StatusRestart = 4;
  localparam int unsigned ModeMod = 0;
  localparam int unsigned ModeDiff = 1;
  localparam int unsigned ModeSpacing = 4;
  localparam int unsigned EstLagLow = 0;
  localparam int unsigned EstLagWidth = 5;
  localparam int unsigned EstShiftLow = 8;
  localparam int unsigned EstShiftWidth = 4;
  localparam int unsigned FreqLoop = 0;
  localparam int unsigned FreqGainLow = 4;
  localparam int unsigned FreqGainWidth = 3;
  localparam int unsigned FreqKeepDelta = 8;
  localparam int unsigned QamShiftLow = 0;
  localparam int unsigned QamShiftWidth = 3;
  localparam int unsigned QamSliceLow = 8;
  localparam int unsigned QamSliceWidth = SampleWidth - 1;
  localparam int unsigned PilotWidth = $bits(pilot_entry_t);

  logic pready_q;

  word_t word;
  logic [IndexWidth-1:0] table_index;
  logic hit_id;
  logic hit_ctrl;
  logic hit_status;
  logic hit_mode;
  logic hit_est;
  logic hit_delta;
  logic hit_freq;
  logic hit_ring_inner;
  logic hit_ring_outer;
  logic hit_qam;
  logic hit_signal;
  logic hit_beta;
  logic hit_pilot;
  logic hit_mspe_window;
  logic hit_slip_count;
  logic hit_pilot_errors;
  logic hit_mspe_num;
  logic hit_mspe_den;
  logic hit_mspe_pilots;
  logic hit_delta_now;
  logic monitor;
  logic mapped;
  logic shadowed_symbol;
  logic shadowed_estimator;
  logic shadowed;

  logic access_phase;
  logic write;
  logic error;
  logic [31:0] read_data;
  logic [31:0] write_mask;
  logic [31:0] write_data;

  logic shadow_write;
  logic ctrl_write;
  logic cancel_command;
  logic apply_command;
  logic cancel_refused;
  logic restart_command;

  logic pending_q;
  logic tagged_q;
  logic restart_pending_q;
  logic [WindowWidth-1:0] window_q;

  settings_t shadow_q;
  coef_t [Lanes-1:0] beta_q;

  // Ready after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q <= 1'b0;
    end else begin
      pready_q <= 1'b1;
    end
  end

  // Byte offset and protection are ignored
  logic unused_request;
  assign unused_request = ^{apb_req_i.paddr[1:0], apb_req_i.pprot};

  // Address decode
  assign word = apb_req_i.paddr[ApbAddrWidth-1:2];
  assign table_index = word[IndexWidth-1:0];

  assign hit_id = word == WordId;
  assign hit_ctrl = word == WordCtrl;
  assign hit_status = word == WordStatus;
  assign hit_mode = word == WordMode;
  assign hit_est = word == WordEst;
  assign hit_delta = word == WordDelta;
  assign hit_freq = word == WordFreq;
  assign hit_ring_inner = word == WordRingInner;
  assign hit_ring_outer = word == WordRingOuter;
  assign hit_qam = word == WordQam;
  assign hit_signal = word == WordSignal;
  assign hit_beta = word >= WordBeta && word < WordBeta + word_t'(Lanes);
  assign hit_pilot = word >= WordPilot && word < WordPilot + word_t'(PilotTableDepth);
  assign shadowed_symbol = hit_mode || hit_ring_inner || hit_ring_outer || hit_qam || hit_pilot;
  assign shadowed_estimator = hit_est || hit_delta || hit_freq || hit_signal || hit_beta;
  assign shadowed = shadowed_symbol || shadowed_estimator;
  assign hit_mspe_window = word == WordMspeWindow;
  assign hit_slip_count = word == WordSlipCount;
  assign hit_pilot_errors = word == WordPilotErrors;
  assign hit_mspe_num = word == WordMspeNum;
  assign hit_mspe_den = word == WordMspeDen;
  assign hit_mspe_pilots = word == WordMspePilots;
  assign hit_delta_now = word == WordDeltaNow;
  assign monitor = hit_slip_count || hit_pilot_errors || hit_mspe_num || hit_mspe_den ||
      hit_mspe_pilots || hit_delta_now;
  assign mapped = shadowed || hit_id || hit_ctrl || hit_status || hit_mspe_window || monitor;

  // Access phase
  assign access_phase = apb_req_i.psel && apb_req_i.penable;
  assign write = access_phase && pready_q && apb_req_i.pwrite;

  for (genvar b = 0; b < 4; b++) begin : g_strobe
    assign write_mask[8*b+:8] = {8{apb_req_i.pstrb[b]}};
  end

  // Bytes whose strobe is low keep the addressed register's value
  assign write_data = (read_data & ~write_mask) | (apb_req_i.pwdata & write_mask);

  assign ctrl_write = write && hit_ctrl && apb_req_i.pstrb[0];
  assign cancel_command = ctrl_write && apb_req_i.pwdata[CtrlCancel];
  assign apply_command = ctrl_write && apb_req_i.pwdata[CtrlApply] && !apb_req_i.pwdata[CtrlCancel];
  assign cancel_refused = apb_req_i.pstrb[0] && apb_req_i.pwdata[CtrlCancel] && tagged_q;
  assign restart_command = ctrl_write && apb_req_i.pwdata[CtrlRestart];
  assign shadow_write = write && shadowed && !pending_q;

  assign error = !mapped || (apb_req_i.pwrite && shadowed && pending_q) ||
      (apb_req_i.pwrite && hit_ctrl && cancel_refused);

  // Read data
  always_comb begin
    read_data = '0;
    if (hit_id) begin
      read_data = IdValue;
    end
    if (hit_status) begin
      read_data[StatusSync] = sync_i;
      read_data[StatusPending] = pending_q;
      read_data[StatusTagged] = tagged_q;
      read_data[StatusSignal] = signal_i;
      read_data[StatusRestart] = restart_pending_q;
    end
    if (hit_mode) begin
      read_data[ModeMod] = shadow_q.mod_16qam;
      read_data[ModeDiff] = shadow_q.differential;
      read_data[ModeSpacing] = shadow_q.pilot_spacing_64;
    end
    if (hit_est) begin
      read_data[EstLagLow+:EstLagWidth] = shadow_q.lag;
      read_data[EstShiftLow+:EstShiftWidth] = shadow_q.u_shift;
    end
    if (hit_delta) begin
      read_data[DeltaWidth-1:0] = unsigned'(shadow_q.delta);
    end
    if (hit_freq) begin
      read_data[FreqLoop] = shadow_q.loop_enable;
      read_data[FreqGainLow+:FreqGainWidth] = shadow_q.loop_gain;
      read_data[FreqKeepDelta] = shadow_q.keep_delta;
    end
    if (hit_ring_inner) begin
      read_data[RingWidth-1:0] = shadow_q.ring_inner;
    end
    if (hit_ring_outer) begin
      read_data[RingWidth-1:0] = shadow_q.ring_outer;
    end
    if (hit_qam) begin
      read_data[QamShiftLow+:QamShiftWidth] = shadow_q.outer_shift;
      read_data[QamSliceLow+:QamSliceWidth] = shadow_q.slice_threshold;
    end
    if (hit_signal) begin
      read_data[SignalWidth-1:0] = shadow_q.signal_threshold;
    end
    for (int j = 0; j < Lanes; j++) begin
      if (hit_beta && word == WordBeta + word_t'(j)) begin
        read_data[CoefWidth-1:0] = beta_q[j];
      end
    end
    if (hit_pilot) begin
      read_data[PilotWidth-1:0] = shadow_q.pilot_table[table_index];
    end
    if (hit_mspe_window) begin
      read_data[WindowWidth-1:0] = window_q;
    end
    if (hit_slip_count) begin
      read_data[MonitorCountWidth-1:0] = slip_count_i;
    end
    if (hit_pilot_errors) begin
      read_data[MonitorCountWidth-1:0] = pilot_error_count_i;
    end
    if (hit_mspe_num) begin
      read_data[MspeWidth-1:0] = mspe_num_i;
    end
    if (hit_mspe_den) begin
      read_data[MspeWidth-1:0] = mspe_den_i;
    end
    if (hit_mspe_pilots) begin
      read_data[MonitorCountWidth-1:0] = mspe_pilots_i;
    end
    if (hit_delta_now) begin
      read_data[DeltaWidth-1:0] = unsigned'(delta_i);
    end
  end

  always_comb begin
    apb_resp_o = '0;
    apb_resp_o.pready = pready_q;
    if (access_phase) begin
      apb_resp_o.pslverr = error;
      apb_resp_o.prdata  = apb_req_i.pwrite ? '0 : read_data;
    end
  end

  // Shadow settings
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= SettingsReset;
    end else if (shadow_write) begin
      if (hit_mode) begin
        shadow_q.mod_16qam <= write_data[ModeMod];
        shadow_q.differential <= write_data[ModeDiff];
        shadow_q.pilot_spacing_64 <= write_data[ModeSpacing];
      end
      if (hit_est) begin
        shadow_q.lag <= write_data[EstLagLow+:EstLagWidth];
        shadow_q.u_shift <= write_data[EstShiftLow+:EstShiftWidth];
      end
      if (hit_delta) begin
        shadow_q.delta <= signed'(write_data[DeltaWidth-1:0]);
      end
      if (hit_freq) begin
        shadow_q.loop_enable <= write_data[FreqLoop];
        shadow_q.loop_gain   <= write_data[FreqGainLow+:FreqGainWidth];
        shadow_q.keep_delta  <= write_data[FreqKeepDelta];
      end
      if (hit_ring_inner) begin
        shadow_q.ring_inner <= write_data[RingWidth-1:0];
      end
      if (hit_ring_outer) begin
        shadow_q.ring_outer <= write_data[RingWidth-1:0];
      end
      if (hit_qam) begin
        shadow_q.outer_shift <= write_data[QamShiftLow+:QamShiftWidth];
        shadow_q.slice_threshold <= write_data[QamSliceLow+:QamSliceWidth];
      end
      if (hit_signal) begin
        shadow_q.signal_threshold <= write_data[SignalWidth-1:0];
      end
      if (hit_pilot) begin
        shadow_q.pilot_table[table_index] <= write_data[PilotWidth-1:0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beta_q <= '0;
    end else if (shadow_write && hit_beta) begin
      for (int j = 0; j < Lanes; j++) begin
        if (word == WordBeta + word_t'(j)) begin
          beta_q[j] <= write_data[CoefWidth-1:0];
        end
      end
    end
  end

  assign settings_o = shadow_q;
  assign beta_o = beta_q;

  // APPLY and CANCEL
  // A CANCEL in the cycle of the tagging beat loses, because ingress has already tagged that beat.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      tagged_q  <= 1'b0;
    end else if (apply_done_i) begin
      pending_q <= 1'b0;
      tagged_q  <= 1'b0;
    end else begin
      if (apply_tagged_i) begin
        tagged_q <= 1'b1;
      end
      if (apply_command && !pending_q) begin
        pending_q <= 1'b1;
      end
      if (cancel_command && pending_q && !tagged_q && !apply_tagged_i) begin
        pending_q <= 1'b0;
      end
    end
  end

  assign apply_request_o = pending_q && !tagged_q;

  // RESTART
  // A RESTART written in the cycle of the tagging beat is dropped, because it was written while one was
  // pending.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_pending_q <= 1'b0;
    end else if (restart_tagged_i) begin
      restart_pending_q <= 1'b0;
    end else if (restart_command) begin
      restart_pending_q <= 1'b1;
    end
  end

  assign restart_request_o = restart_pending_q;

  // Monitor window and CLEAR
  // The window register is not shadowed, so it can be written while an APPLY is pending.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q <= WindowWidth'(WindowReset);
    end else if (write && hit_mspe_window) begin
      window_q <= write_data[WindowWidth-1:0];
    end
  end

  assign mspe_window_o = window_q;
  assign mspe_window_write_o = write && hit_mspe_window;
  assign monitor_clear_o = ctrl_write && apb_req_i.pwdata[CtrlClear];

  // Assertions
`ifndef SYNTHESIS
  // Reset itself is checked here, so this one has no disable
  // verilator lint_off SYNCASYNCNET
  a_pready_low_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !apb_resp_o.pready);
  // verilator lint_on SYNCASYNCNET

  a_tagged_only_while_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tagged_q |-> pending_q);
  a_tag_needs_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apply_tagged_i |-> apply_request_o);
  a_done_needs_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apply_done_i |-> tagged_q);
  a_restart_tag_needs_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) restart_tagged_i |-> restart_request_o);
  a_restart_held_until_tagged :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      restart_request_o && !restart_tagged_i |=> restart_request_o);
  a_window_stable_without_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !mspe_window_write_o |=> $stable(
      mspe_window_o
  ));
  a_actions_only_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !access_phase |-> !monitor_clear_o && !mspe_window_write_o);
  a_shadow_stable_while_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_q |=> $stable(
      settings_o
  ) && $stable(
      beta_o
  ));
  a_response_only_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !access_phase |-> !apb_resp_o.pslverr && apb_resp_o.prdata == '0);
`endif

endmodule
