// The APB4 register file holds the settings of the equalizer, gives access to the taps and keeps the status
// and window monitors. Tap writes go straight to the tap bank and are refused unless the window in progress
// is frozen, no update is pending and the index is in range. The monitors load the report of each window
// from the tap bank.
module cpr_eq_regs #(
    parameter cpr_eq_pkg::cpr_eq_cfg_t CFG = cpr_eq_pkg::CPR_EQ_CFG_DEFAULT,
    parameter type apb_req_t = cpr_eq_beat_pkg::apb_req_t,
    parameter type apb_resp_t = cpr_eq_beat_pkg::apb_resp_t
) (
    input  logic                                                                    clk_i,
    input  logic                                                                    rst_ni,
    input  apb_req_t                                                                apb_req_i,
    output apb_resp_t                                                               apb_resp_o,
    output cpr_eq_pkg::settings_t                                                   settings_o,
    output logic                                                                    tap_reset_o,
    output logic                         [$clog2(cpr_eq_pkg::Filters*CFG.taps)-1:0] tap_index_o,
    output logic                                                                    tap_write_re_o,
    output logic                                                                    tap_write_im_o,
    output cpr_eq_pkg::acc_t                                                        tap_wdata_o,
    input  cpr_eq_pkg::cplx_acc_t                                                   tap_rdata_i,
    input  cpr_eq_pkg::window_settings_t                                            window_i,
    input  logic                                                                    pending_i,
    input  logic                                                                    started_i,
    input  logic                         [          cpr_eq_pkg::BeatCountWidth-1:0] beat_count_i,
    input  logic                                                                    report_valid_i,
    input  cpr_eq_pkg::report_t                                                     report_i
);

  import cpr_eq_pkg::*;

  localparam int unsigned TapCount = Filters * CFG.taps;
  localparam int unsigned TapIndexWidth = $clog2(TapCount);
  localparam int unsigned TapIndexFieldWidth = 7;
  localparam int unsigned WordWidth = ApbAddrWidth - 2;
  localparam logic [31:0] IdValue = 32'h4551_5510;

  typedef logic [WordWidth-1:0] word_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [TapIndexFieldWidth-1:0] tap_index_t;

  // Word offsets
  localparam word_t WordId = word_t'('h000 >> 2);
  localparam word_t WordCtrl = word_t'('h004 >> 2);
  localparam word_t WordCommand = word_t'('h008 >> 2);
  localparam word_t WordR2 = word_t'('h00c >> 2);
  localparam word_t WordDdLevel = word_t'('h010 >> 2);
  localparam word_t WordStep = word_t'('h014 >> 2);
  localparam word_t WordWindow = word_t'('h018 >> 2);
  localparam word_t WordTrack = word_t'('h01c >> 2);
  localparam word_t WordTrackThreshold = word_t'('h020 >> 2);
  localparam word_t WordRing = word_t'('h024 >> 2);
  localparam word_t WordLos = word_t'('h028 >> 2);
  localparam word_t WordFloor = word_t'('h02c >> 2);
  localparam word_t WordRho = word_t'('h030 >> 2);
  localparam word_t WordCentre = word_t'('h034 >> 2);
  localparam word_t WordTapIndex = word_t'('h040 >> 2);
  localparam word_t WordTapRe = word_t'('h044 >> 2);
  localparam word_t WordTapIm = word_t'('h048 >> 2);
  localparam word_t WordStatus = word_t'('h050 >> 2);
  localparam word_t WordBeatCount = word_t'('h054 >> 2);
  localparam word_t WordErrorPower = word_t'('h058 >> 2);
  localparam word_t WordDegenCount = word_t'('h05c >> 2);
  localparam word_t WordLosCount = word_t'('h060 >> 2);
  localparam word_t WordReloadCount = word_t'('h064 >> 2);
  localparam word_t WordOmega = word_t'('h068 >> 2);
  localparam word_t WordWindowCount = word_t'('h06c >> 2);
  localparam word_t WordShiftCount = word_t'('h070 >> 2);
  localparam word_t WordCentroid = word_t'('h074 >> 2);

  // Field positions
  localparam int unsigned CtrlModeLow = 0;
  localparam int unsigned CtrlQam16 = 2;
  localparam int unsigned CtrlFreeze = 3;
  localparam int unsigned CtrlXyAlign = 4;
  localparam int unsigned CtrlCentre = 5;
  localparam int unsigned CommandTapReset = 0;
  localparam int unsigned CommandClear = 1;
  localparam int unsigned R2QpskLow = 0;
  localparam int unsigned R2Qam16Low = 16;
  localparam int unsigned LevelQpskLow = 0;
  localparam int unsigned LevelQam16Low = 8;
  localparam int unsigned StepMuCmaLow = 0;
  localparam int unsigned StepMuDdLow = 8;
  localparam int unsigned StepLambdaLow = 16;
  localparam int unsigned StepXyShiftLow = 24;
  localparam int unsigned WindowGlogLow = 0;
  localparam int unsigned WindowAutoLow = 8;
  localparam int unsigned TrackSmoothLow = 0;
  localparam int unsigned TrackCmaShiftLow = 8;
  localparam int unsigned RingInnerLow = 0;
  localparam int unsigned RingOuterLow = 16;
  localparam int unsigned CentreTcLow = 0;
  localparam int unsigned CentreTdLow = 8;
  localparam int unsigned CentroidXLow = 0;
  localparam int unsigned CentroidYLow = 16;
  localparam int unsigned StatusModeLow = 0;
  localparam int unsigned StatusDd = 2;
  localparam int unsigned StatusFrozen = 3;
  localparam int unsigned StatusPending = 4;
  localparam int unsigned StatusLos = 5;
  localparam int unsigned StatusStarted = 6;

  logic pready_q;

  word_t word;
  logic mapped;
  logic read_only;
  logic hit_tap;
  logic index_ok;
  logic tap_open;

  logic access_phase;
  logic write;
  logic error;
  logic [31:0] read_data;
  logic [31:0] write_mask;
  logic [31:0] write_data;
  logic write_taken;
  logic clear;

  settings_t settings_q;
  settings_t settings_d;
  tap_index_t tap_index_q;

  logic los_q;
  logic [PowerWidth-1:0] error_power_q;
  angle_t omega_q;
  count_t degen_count_q;
  count_t los_count_q;
  count_t reload_count_q;
  count_t shift_count_q;
  logic [31:0] window_count_q;
  centroid_t centroid_x_q;
  centroid_t centroid_y_q;

  // Ready after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q <= 1'b0;
    end else begin
      pready_q <= 1'b1;
    end
  end

  // Unused byte offset, protection and other window settings
  logic unused_inputs;
  assign unused_inputs = ^{apb_req_i.paddr[1:0], apb_req_i.pprot, window_i};

  // Address decode
  assign word = apb_req_i.paddr[ApbAddrWidth-1:2];

  always_comb begin
    read_only = 1'b0;
    unique case (word)
      WordId, WordStatus, WordBeatCount, WordErrorPower, WordDegenCount, WordLosCount,
          WordReloadCount, WordOmega, WordWindowCount, WordShiftCount, WordCentroid: begin
        mapped = 1'b1;
        read_only = 1'b1;
      end
      WordCtrl, WordCommand, WordR2, WordDdLevel, WordStep, WordWindow, WordTrack,
          WordTrackThreshold, WordRing, WordLos, WordFloor, WordRho, WordCentre, WordTapIndex,
          WordTapRe, WordTapIm: begin
        mapped = 1'b1;
      end
      default: begin
        mapped = 1'b0;
      end
    endcase
  end

  // Tap access
  assign hit_tap = word == WordTapRe || word == WordTapIm;
  assign index_ok = tap_index_q < tap_index_t'(TapCount);
  assign tap_open = window_i.settings.freeze && !pending_i;
  assign tap_index_o = tap_index_q[TapIndexWidth-1:0];

  // Access phase
  assign access_phase = apb_req_i.psel && apb_req_i.penable;
  assign write = access_phase && pready_q && apb_req_i.pwrite;

  assign error = !mapped || (apb_req_i.pwrite && read_only) || (hit_tap && !index_ok) ||
      (apb_req_i.pwrite && hit_tap && !tap_open);

  for (genvar b = 0; b < 4; b++) begin : g_strobe
    assign write_mask[8*b+:8] = {8{apb_req_i.pstrb[b]}};
  end

  // Bytes with a low strobe keep their value
  assign write_data = (read_data & ~write_mask) | (apb_req_i.pwdata & write_mask);

  // Read data
  always_comb begin
    read_data = '0;
    unique case (word)
      WordId: begin
        read_data = IdValue;
      end
      WordCtrl: begin
        read_data[CtrlModeLow+:2] = settings_q.mode;
        read_data[CtrlQam16] = settings_q.mod_16qam;
        read_data[CtrlFreeze] = settings_q.freeze;
        read_data[CtrlXyAlign] = settings_q.xy_align;
        read_data[CtrlCentre] = settings_q.centre;
      end
      WordR2: begin
        read_data[R2QpskLow+:16]  = settings_q.r2_qpsk;
        read_data[R2Qam16Low+:16] = settings_q.r2_16qam;
      end
      WordDdLevel: begin
        read_data[LevelQpskLow+:8]  = settings_q.level_qpsk;
        read_data[LevelQam16Low+:8] = settings_q.level_16qam;
      end
      WordStep: begin
        read_data[StepMuCmaLow+:5] = settings_q.mu_cma;
        read_data[StepMuDdLow+:5] = settings_q.mu_dd;
        read_data[StepLambdaLow+:5] = settings_q.lambda;
        read_data[StepXyShiftLow+:4] = settings_q.xy_shift;
      end
      WordWindow: begin
        read_data[WindowGlogLow+:3] = settings_q.glog;
        read_data[WindowAutoLow+:8] = settings_q.auto_windows;
      end
      WordTrack: begin
        read_data[TrackSmoothLow+:4]   = settings_q.freq_smooth;
        read_data[TrackCmaShiftLow+:5] = settings_q.cma_shift;
      end
      WordTrackThreshold: begin
        read_data[19:0] = settings_q.track_threshold;
      end
      WordRing: begin
        read_data[RingInnerLow+:16] = settings_q.ring_inner;
        read_data[RingOuterLow+:16] = settings_q.ring_outer;
      end
      WordLos: begin
        read_data[19:0] = settings_q.los_threshold;
      end
      WordFloor: begin
        read_data[19:0] = settings_q.floor_threshold;
      end
      WordRho: begin
        read_data[7:0] = settings_q.rho;
      end
      WordCentre: begin
        read_data[CentreTcLow+:CentreLimitWidth] = settings_q.centre_tc;
        read_data[CentreTdLow+:CentreLimitWidth] = settings_q.centre_td;
      end
      WordTapIndex: begin
        read_data[TapIndexFieldWidth-1:0] = tap_index_q;
      end
      WordTapRe: begin
        if (index_ok) begin
          read_data = 32'(tap_rdata_i.re);
        end
      end
      WordTapIm: begin
        if (index_ok) begin
          read_data = 32'(tap_rdata_i.im);
        end
      end
      WordStatus: begin
        read_data[StatusModeLow+:2] = window_i.settings.mode;
        read_data[StatusDd] = window_i.dd;
        read_data[StatusFrozen] = window_i.settings.freeze;
        read_data[StatusPending] = pending_i;
        read_data[StatusLos] = los_q;
        read_data[StatusStarted] = started_i;
      end
      WordBeatCount: begin
        read_data = beat_count_i;
      end
      WordErrorPower: begin
        read_data = error_power_q;
      end
      WordDegenCount: begin
        read_data[CountWidth-1:0] = degen_count_q;
      end
      WordLosCount: begin
        read_data[CountWidth-1:0] = los_count_q;
      end
      WordReloadCount: begin
        read_data[CountWidth-1:0] = reload_count_q;
      end
      WordOmega: begin
        read_data = 32'(omega_q);
      end
      WordWindowCount: begin
        read_data = window_count_q;
      end
      WordShiftCount: begin
        read_data[CountWidth-1:0] = shift_count_q;
      end
      WordCentroid: begin
        read_data[CentroidXLow+:CentroidWidth] = centroid_x_q;
        read_data[CentroidYLow+:CentroidWidth] = centroid_y_q;
      end
      default: begin
        read_data = '0;
      end
    endcase
  end

  always_comb begin
    apb_resp_o = '0;
    apb_resp_o.pready = pready_q;
    if (access_phase) begin
      apb_resp_o.pslverr = error;
      apb_resp_o.prdata  = apb_req_i.pwrite ? '0 : read_data;
    end
  end

  // Settings
  // settings_o is the next state, because a write that completes in the cycle of a window's first beat must
  // reach the copy that the ingress takes at that beat.
  assign write_taken = write && !error;

  always_comb begin
    settings_d = settings_q;
    if (write_taken) begin
      unique case (word)
        WordCtrl: begin
          settings_d.mode = mode_e'(write_data[CtrlModeLow+:2]);
          settings_d.mod_16qam = write_data[CtrlQam16];
          settings_d.freeze = write_data[CtrlFreeze];
          settings_d.xy_align = write_data[CtrlXyAlign];
          settings_d.centre = write_data[CtrlCentre];
        end
        WordR2: begin
          settings_d.r2_qpsk  = write_data[R2QpskLow+:16];
          settings_d.r2_16qam = write_data[R2Qam16Low+:16];
        end
        WordDdLevel: begin
          settings_d.level_qpsk  = write_data[LevelQpskLow+:8];
          settings_d.level_16qam = write_data[LevelQam16Low+:8];
        end
        WordStep: begin
          settings_d.mu_cma = write_data[StepMuCmaLow+:5];
          settings_d.mu_dd = write_data[StepMuDdLow+:5];
          settings_d.lambda = write_data[StepLambdaLow+:5];
          settings_d.xy_shift = write_data[StepXyShiftLow+:4];
        end
        WordWindow: begin
          settings_d.glog = write_data[WindowGlogLow+:3];
          settings_d.auto_windows = write_data[WindowAutoLow+:8];
        end
        WordTrack: begin
          settings_d.freq_smooth = write_data[TrackSmoothLow+:4];
          settings_d.cma_shift   = write_data[TrackCmaShiftLow+:5];
        end
        WordTrackThreshold: begin
          settings_d.track_threshold = write_data[19:0];
        end
        WordRing: begin
          settings_d.ring_inner = write_data[RingInnerLow+:16];
          settings_d.ring_outer = write_data[RingOuterLow+:16];
        end
        WordLos: begin
          settings_d.los_threshold = write_data[19:0];
        end
        WordFloor: begin
          settings_d.floor_threshold = write_data[19:0];
        end
        WordRho: begin
          settings_d.rho = write_data[7:0];
        end
        WordCentre: begin
          settings_d.centre_tc = write_data[CentreTcLow+:CentreLimitWidth];
          settings_d.centre_td = write_data[CentreTdLow+:CentreLimitWidth];
        end
        default: begin
          settings_d = settings_q;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settings_q <= SettingsReset;
    end else begin
      settings_q <= settings_d;
    end
  end

  assign settings_o = settings_d;

  // Tap index and tap port
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tap_index_q <= '0;
    end else if (write && word == WordTapIndex) begin
      tap_index_q <= write_data[TapIndexFieldWidth-1:0];
    end
  end

  assign tap_write_re_o = write_taken && word == WordTapRe;
  assign tap_write_im_o = write_taken && word == WordTapIm;
  assign tap_wdata_o = write_data[AccWidth-1:0];

  // Commands
  assign tap_reset_o = write && word == WordCommand && write_data[CommandTapReset];
  assign clear = write && word == WordCommand && write_data[CommandClear];

  // Window monitors
  function automatic count_t count_event(count_t count, logic event_seen);
    return (event_seen && count != '1) ? count + 1'b1 : count;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      los_q <= 1'b0;
      error_power_q <= '0;
      omega_q <= '0;
    end else if (report_valid_i) begin
      los_q <= report_i.los;
      error_power_q <= report_i.error_power;
      omega_q <= report_i.omega;
    end
  end

  // Centroids, from measured windows only
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      centroid_x_q <= '0;
      centroid_y_q <= '0;
    end else if (report_valid_i && report_i.measured) begin
      centroid_x_q <= report_i.centroid_x;
      centroid_y_q <= report_i.centroid_y;
    end
  end

  // CLEAR in the cycle of a report clears first, and the report then counts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      degen_count_q <= '0;
      los_count_q <= '0;
      reload_count_q <= '0;
      shift_count_q <= '0;
      window_count_q <= '0;
    end else if (clear || report_valid_i) begin
      degen_count_q <= count_event(clear ? '0 : degen_count_q, report_valid_i && report_i.reinit);
      los_count_q <= count_event(clear ? '0 : los_count_q, report_valid_i && report_i.los);
      reload_count_q <= count_event(clear ? '0 : reload_count_q, report_valid_i && report_i.reload);
      shift_count_q <= count_event(clear ? '0 : shift_count_q, report_valid_i && report_i.shift);
      window_count_q <= (clear ? '0 : window_count_q) + 32'(report_valid_i);
    end
  end

  // Assertions
`ifndef SYNTHESIS
  // No disable, because this checks reset itself
  // verilator lint_off SYNCASYNCNET
  a_pready_low_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !apb_resp_o.pready);
  // verilator lint_on SYNCASYNCNET

  a_response_only_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !access_phase |-> !apb_resp_o.pslverr && apb_resp_o.prdata == '0);
  a_actions_only_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !access_phase |-> !tap_reset_o && !tap_write_re_o && !tap_write_im_o && !clear);
  a_tap_write_only_when_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tap_write_re_o || tap_write_im_o |-> window_i.settings.freeze && !pending_i && index_ok);
  a_tap_write_one_part :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(tap_write_re_o && tap_write_im_o));
  a_error_changes_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      access_phase && error |-> !tap_write_re_o && !tap_write_im_o && settings_d == settings_q);
  a_settings_only_by_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !write_taken |-> settings_o == settings_q);
  a_tap_index_stable_without_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(write && word == WordTapIndex) |=> $stable(
      tap_index_q
  ));
  a_window_count_steps :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !clear |=> window_count_q == $past(
      window_count_q
  ) + 32'($past(
      report_valid_i
  )));
  a_counts_never_wrap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !clear |=> degen_count_q >= $past(
      degen_count_q
  ) && los_count_q >= $past(
      los_count_q
  ) && reload_count_q >= $past(
      reload_count_q
  ) && shift_count_q >= $past(
      shift_count_q
  ));
  a_monitors_stable_without_report :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !report_valid_i |=> $stable(
      los_q
  ) && $stable(
      error_power_q
  ) && $stable(
      omega_q
  ));
  a_shift_count_steps :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !clear |=> shift_count_q == $past(
      count_event(shift_count_q, report_valid_i && report_i.shift)
  ));
  a_clear_empties_counts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      clear |=> shift_count_q <= 1 && degen_count_q <= 1 && los_count_q <= 1 && reload_count_q <= 1 &&
      window_count_q <= 1);
  a_centroid_loads :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      report_valid_i && report_i.measured |=> centroid_x_q == $past(
      report_i.centroid_x
  ) && centroid_y_q == $past(
      report_i.centroid_y
  ));
  a_centroid_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(report_valid_i && report_i.measured) |=> $stable(
      centroid_x_q
  ) && $stable(
      centroid_y_q
  ));
`endif

endmodule
