// Unit testbench of cpr_eq_regs against a register model
module tb_cpr_eq_regs;

  import cpr_eq_pkg::*;

`ifdef CPR_EQ_TB_LAYOUT
  localparam cpr_eq_cfg_t Cfg = CPR_EQ_CFG_LAYOUT;
`else
  localparam cpr_eq_cfg_t Cfg = CPR_EQ_CFG_DEFAULT;
`endif
  localparam int unsigned TapCount = Filters * Cfg.taps;
  localparam int unsigned TapIndexWidth = $clog2(TapCount);
  localparam int unsigned RandomCycles = 60000;
  localparam int unsigned SaturationReports = 65540;
  localparam int unsigned Words = 32;
  localparam int unsigned MappedCount = 27;

  typedef cpr_eq_beat_pkg::apb_req_t apb_req_t;
  typedef cpr_eq_beat_pkg::apb_resp_t apb_resp_t;

  // Register kinds of the map
  typedef enum int unsigned {
    KindNone,
    KindRw,
    KindRo,
    KindWo
  } kind_e;

  // Offsets
  localparam int unsigned OffId = 'h000;
  localparam int unsigned OffCtrl = 'h004;
  localparam int unsigned OffCommand = 'h008;
  localparam int unsigned OffR2 = 'h00c;
  localparam int unsigned OffDdLevel = 'h010;
  localparam int unsigned OffStep = 'h014;
  localparam int unsigned OffWindow = 'h018;
  localparam int unsigned OffTrack = 'h01c;
  localparam int unsigned OffTrackThreshold = 'h020;
  localparam int unsigned OffRing = 'h024;
  localparam int unsigned OffLos = 'h028;
  localparam int unsigned OffFloor = 'h02c;
  localparam int unsigned OffRho = 'h030;
  localparam int unsigned OffCentre = 'h034;
  localparam int unsigned OffTapIndex = 'h040;
  localparam int unsigned OffTapRe = 'h044;
  localparam int unsigned OffTapIm = 'h048;
  localparam int unsigned OffStatus = 'h050;
  localparam int unsigned OffBeatCount = 'h054;
  localparam int unsigned OffErrorPower = 'h058;
  localparam int unsigned OffDegenCount = 'h05c;
  localparam int unsigned OffLosCount = 'h060;
  localparam int unsigned OffReloadCount = 'h064;
  localparam int unsigned OffOmega = 'h068;
  localparam int unsigned OffWindowCount = 'h06c;
  localparam int unsigned OffShiftCount = 'h070;
  localparam int unsigned OffCentroid = 'h074;

  localparam int unsigned Mapped[MappedCount] = '{
      OffId,
      OffCtrl,
      OffCommand,
      OffR2,
      OffDdLevel,
      OffStep,
      OffWindow,
      OffTrack,
      OffTrackThreshold,
      OffRing,
      OffLos,
      OffFloor,
      OffRho,
      OffCentre,
      OffTapIndex,
      OffTapRe,
      OffTapIm,
      OffStatus,
      OffBeatCount,
      OffErrorPower,
      OffDegenCount,
      OffLosCount,
      OffReloadCount,
      OffOmega,
      OffWindowCount,
      OffShiftCount,
      OffCentroid
  };

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  apb_req_t apb_req;
  apb_resp_t apb_resp;
  settings_t settings;
  logic tap_reset;
  logic [TapIndexWidth-1:0] tap_index;
  logic tap_write_re;
  logic tap_write_im;
  acc_t tap_wdata;
  cplx_acc_t tap_rdata;
  window_settings_t window;
  logic pending;
  logic started;
  logic [BeatCountWidth-1:0] beat_count;
  logic report_valid;
  report_t report;

  // Clock starts after reset is asserted, to give the flops a falling edge of rst_n
  initial begin
    #4;
    forever #1 clk = ~clk;
  end

  cpr_eq_regs #(
      .CFG(Cfg),
      .apb_req_t(apb_req_t),
      .apb_resp_t(apb_resp_t)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .apb_req_i(apb_req),
      .apb_resp_o(apb_resp),
      .settings_o(settings),
      .tap_reset_o(tap_reset),
      .tap_index_o(tap_index),
      .tap_write_re_o(tap_write_re),
      .tap_write_im_o(tap_write_im),
      .tap_wdata_o(tap_wdata),
      .tap_rdata_i(tap_rdata),
      .window_i(window),
      .pending_i(pending),
      .started_i(started),
      .beat_count_i(beat_count),
      .report_valid_i(report_valid),
      .report_i(report)
  );

  // Register model, words as software sees them
  logic [31:0] word_q[Words];
  logic ready_q;
  logic los_q;
  logic [31:0] error_power_q;
  logic [31:0] omega_q;
  logic [31:0] degen_q;
  logic [31:0] los_count_q;
  logic [31:0] reload_q;
  logic [31:0] windows_q;
  logic [31:0] shift_q;
  logic [31:0] centroid_q;

  function automatic kind_e kind_of(int unsigned offset);
    case (offset)
      OffId, OffStatus, OffBeatCount, OffErrorPower, OffDegenCount, OffLosCount, OffReloadCount,
          OffOmega, OffWindowCount, OffShiftCount, OffCentroid:
      return KindRo;
      OffCommand: return KindWo;
      OffCtrl, OffR2, OffDdLevel, OffStep, OffWindow, OffTrack, OffTrackThreshold, OffRing, OffLos,
          OffFloor, OffRho, OffCentre, OffTapIndex, OffTapRe, OffTapIm:
      return KindRw;
      default: return KindNone;
    endcase
  endfunction

  // Writable bits of the stored registers
  function automatic logic [31:0] writable(int unsigned offset);
    case (offset)
      OffCtrl: return 32'h0000_003f;
      OffR2: return 32'hffff_ffff;
      OffDdLevel: return 32'h0000_ffff;
      OffStep: return 32'h0f1f_1f1f;
      OffWindow: return 32'h0000_ff07;
      OffTrack: return 32'h0000_1f0f;
      OffTrackThreshold, OffLos, OffFloor: return 32'h000f_ffff;
      OffRing: return 32'hffff_ffff;
      OffRho: return 32'h0000_00ff;
      OffCentre: return 32'h0000_3f3f;
      OffTapIndex: return 32'h0000_007f;
      default: return 32'h0;
    endcase
  endfunction

  function automatic logic [31:0] reset_value(int unsigned offset);
    case (offset)
      OffCtrl: return 32'h30;
      OffR2: return (32'd2970 << 16) | 32'd4050;
      OffDdLevel: return (32'd15 << 8) | 32'd45;
      OffStep: return (32'd2 << 24) | (32'd4 << 8) | 32'd4;
      OffWindow: return 32'd16 << 8;
      OffTrack: return (32'd16 << 8) | 32'd4;
      OffTrackThreshold: return 32'd64;
      OffRing: return (32'd3100 << 16) | 32'd1100;
      OffLos: return 32'd16;
      OffFloor: return 32'd64;
      OffRho: return 32'd128;
      OffCentre: return (32'd4 << 8) | 32'd6;
      default: return 32'h0;
    endcase
  endfunction

  task automatic model_reset();
    for (int unsigned w = 0; w < Words; w++) begin
      word_q[w] = reset_value(4 * w);
    end
    ready_q = 1'b0;
    los_q = 1'b0;
    error_power_q = '0;
    omega_q = '0;
    degen_q = '0;
    los_count_q = '0;
    reload_q = '0;
    windows_q = '0;
    shift_q = '0;
    centroid_q = '0;
  endtask

  // Settings from the register words
  function automatic settings_t decode(input logic [31:0] words[Words]);
    settings_t decoded;
    logic [31:0] word;
    word = words[OffCtrl/4];
    decoded.mode = mode_e'(word[1:0]);
    decoded.mod_16qam = word[2];
    decoded.freeze = word[3];
    decoded.xy_align = word[4];
    decoded.centre = word[5];
    word = words[OffR2/4];
    decoded.r2_qpsk = word[15:0];
    decoded.r2_16qam = word[31:16];
    word = words[OffDdLevel/4];
    decoded.level_qpsk = word[7:0];
    decoded.level_16qam = word[15:8];
    word = words[OffStep/4];
    decoded.mu_cma = word[4:0];
    decoded.mu_dd = word[12:8];
    decoded.lambda = word[20:16];
    decoded.xy_shift = word[27:24];
    word = words[OffWindow/4];
    decoded.glog = word[2:0];
    decoded.auto_windows = word[15:8];
    word = words[OffTrack/4];
    decoded.freq_smooth = word[3:0];
    decoded.cma_shift = word[12:8];
    decoded.track_threshold = words[OffTrackThreshold/4][19:0];
    word = words[OffRing/4];
    decoded.ring_inner = word[15:0];
    decoded.ring_outer = word[31:16];
    decoded.los_threshold = words[OffLos/4][19:0];
    decoded.floor_threshold = words[OffFloor/4][19:0];
    decoded.rho = words[OffRho/4][7:0];
    word = words[OffCentre/4];
    decoded.centre_tc = word[5:0];
    decoded.centre_td = word[13:8];
    return decoded;
  endfunction

  function automatic logic index_in_range();
    return word_q[OffTapIndex/4] < TapCount;
  endfunction

  function automatic logic [31:0] model_read(int unsigned offset);
    case (offset)
      OffId: return 32'h4551_5510;
      OffCommand: return '0;
      OffTapRe: return index_in_range() ? {{8{tap_rdata.re[23]}}, tap_rdata.re} : '0;
      OffTapIm: return index_in_range() ? {{8{tap_rdata.im[23]}}, tap_rdata.im} : '0;
      OffStatus:
      return {
        25'd0, started, los_q, pending, window.settings.freeze, window.dd, window.settings.mode
      };
      OffBeatCount: return beat_count;
      OffErrorPower: return error_power_q;
      OffDegenCount: return degen_q;
      OffLosCount: return los_count_q;
      OffReloadCount: return reload_q;
      OffOmega: return omega_q;
      OffWindowCount: return windows_q;
      OffShiftCount: return shift_q;
      OffCentroid: return centroid_q;
      default: return kind_of(offset) == KindRw ? word_q[offset/4] : '0;
    endcase
  endfunction

  // Scoreboard and statistics
  int unsigned errors = 0;
  int unsigned reads[Words];
  int unsigned writes[Words];
  int unsigned tap_taken = 0;
  int unsigned refused_freeze = 0;
  int unsigned refused_pending = 0;
  int unsigned refused_index = 0;
  int unsigned unmapped_errors = 0;
  int unsigned read_only_errors = 0;
  int unsigned clear_with_report = 0;
  int unsigned centroid_loads = 0;
  int unsigned centroid_holds = 0;
  int unsigned strobe_partial = 0;
  int unsigned resets = 0;
  logic [31:0] last_read;
  logic last_error;
  logic last_pslverr;

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("%0t: %s", $time, message);
  endtask

  function automatic logic [15:0] bump(logic [31:0] count, logic seen);
    return (seen && count[15:0] != 16'hffff) ? count[15:0] + 16'd1 : count[15:0];
  endfunction

  // Compare the outputs with the model, then step the model
  always @(posedge clk) begin
    int unsigned offset;
    logic access;
    logic error;
    logic write;
    logic taken;
    logic clear;
    logic command_tap_reset;
    logic [31:0] mask;
    logic [31:0] merged;
    logic [31:0] next_words[Words];
    settings_t want_settings;

    offset = 4 * int'(apb_req.paddr[11:2]);
    access = apb_req.psel && apb_req.penable;
    write  = access && ready_q && apb_req.pwrite;
    error  = 1'b0;
    for (int b = 0; b < 4; b++) begin
      mask[8*b+:8] = {8{apb_req.pstrb[b]}};
    end
    merged = (model_read(offset) & ~mask) | (apb_req.pwdata & mask);
    case (kind_of(
        offset
    ))
      KindNone: error = 1'b1;
      KindRo:   error = apb_req.pwrite;
      default:  error = 1'b0;
    endcase
    if (offset == OffTapRe || offset == OffTapIm) begin
      if (!index_in_range()) begin
        error = 1'b1;
      end else if (apb_req.pwrite && !(window.settings.freeze && !pending)) begin
        error = 1'b1;
      end
    end
    taken = write && !error;

    next_words = word_q;
    if (taken && writable(offset) != 0) begin
      next_words[offset/4] = merged & writable(offset);
    end
    clear = taken && offset == OffCommand && merged[1];
    command_tap_reset = taken && offset == OffCommand && merged[0];
    want_settings = decode(next_words);

    if (!rst_n) begin
      if (apb_resp.pready !== 1'b0) fail("PREADY high in reset");
      if (settings !== decode(word_q)) fail("settings not at reset values in reset");
    end else begin
      if (apb_resp.pready !== ready_q)
        fail($sformatf("PREADY %b, expected %b", apb_resp.pready, ready_q));
      if (access) begin
        if (apb_resp.pslverr !== error) begin
          fail($sformatf(
               "PSLVERR %b at 0x%03h write %b, expected %b",
               apb_resp.pslverr,
               offset,
               apb_req.pwrite,
               error
               ));
        end
        if (!apb_req.pwrite && apb_resp.prdata !== model_read(offset)) begin
          fail($sformatf(
               "PRDATA 0x%08h at 0x%03h, expected 0x%08h",
               apb_resp.prdata,
               offset,
               model_read(
                   offset
               )
               ));
        end
      end else if (apb_resp.pslverr !== 1'b0 || apb_resp.prdata !== '0) begin
        fail("response outside an access phase");
      end
      if (settings !== want_settings) begin
        fail($sformatf("settings %h, expected %h", settings, want_settings));
      end
      if (tap_index !== word_q[OffTapIndex/4][TapIndexWidth-1:0]) fail("tap index");
      if (tap_reset !== command_tap_reset) fail($sformatf("tap_reset %b", tap_reset));
      if (tap_write_re !== (taken && offset == OffTapRe))
        fail($sformatf("tap_write_re %b", tap_write_re));
      if (tap_write_im !== (taken && offset == OffTapIm))
        fail($sformatf("tap_write_im %b", tap_write_im));
      if (taken && (offset == OffTapRe || offset == OffTapIm) && tap_wdata !== merged[23:0]) begin
        fail($sformatf("tap data 0x%06h, expected 0x%06h", tap_wdata, merged[23:0]));
      end

      // Statistics
      if (access && ready_q) begin
        if (apb_req.pwrite) begin
          writes[offset/4%Words] += int'(kind_of(offset) != KindNone);
        end else begin
          reads[offset/4%Words] += int'(kind_of(offset) != KindNone);
        end
        unmapped_errors += int'(kind_of(offset) == KindNone);
        read_only_errors += int'(kind_of(offset) == KindRo && apb_req.pwrite);
        tap_taken += int'(taken && (offset == OffTapRe || offset == OffTapIm));
        if (write && (offset == OffTapRe || offset == OffTapIm)) begin
          refused_index += int'(!index_in_range());
          refused_freeze += int'(index_in_range() && !window.settings.freeze);
          refused_pending += int'(index_in_range() && window.settings.freeze && pending);
        end
        strobe_partial += int'(taken && apb_req.pstrb != 4'hf && apb_req.pstrb != 4'h0);
        clear_with_report += int'(clear && report_valid && (report.los || report.reload ||
                                                             report.reinit || report.shift));
        last_read  = model_read(offset);
        last_error = error;
      end

      // The edge
      word_q = next_words;
      if (clear) begin
        degen_q = '0;
        los_count_q = '0;
        reload_q = '0;
        windows_q = '0;
        shift_q = '0;
      end
      if (report_valid) begin
        los_q = report.los;
        error_power_q = report.error_power;
        omega_q = {{16{report.omega[15]}}, report.omega};
        degen_q = 32'(bump(degen_q, report.reinit));
        los_count_q = 32'(bump(los_count_q, report.los));
        reload_q = 32'(bump(reload_q, report.reload));
        windows_q = windows_q + 1;
        shift_q = 32'(bump(shift_q, report.shift));
        if (report.measured) begin
          centroid_q = {report.centroid_y, report.centroid_x};
          centroid_loads++;
        end else begin
          centroid_holds++;
        end
      end
      ready_q = 1'b1;
    end
  end

  always @(negedge rst_n) begin
    model_reset();
  end

  // Inputs beside the APB port
  task automatic draw_sideband(int unsigned report_percent, int unsigned freeze_percent,
                               int unsigned pending_percent);
    window_settings_t window_value;
    report_t report_value;
    for (int unsigned b = 0; b < $bits(window_settings_t); b += 32) begin
      window_value[b+:32] = $urandom();
    end
    for (int unsigned b = 0; b < $bits(report_t); b += 32) begin
      report_value[b+:32] = $urandom();
    end
    window_value.settings.freeze = ($urandom % 100) < freeze_percent;
    window = window_value;
    report = report_value;
    pending = ($urandom % 100) < pending_percent;
    started = 1'($urandom());
    beat_count = $urandom();
    report_valid = ($urandom % 100) < report_percent;
    tap_rdata = cplx_acc_t'({$urandom(), $urandom()} >> 16);
  endtask

  function automatic int unsigned draw_offset();
    int unsigned pick;
    pick = $urandom % 100;
    if (pick < 75) begin
      return Mapped[$urandom%MappedCount] | ($urandom % 4);
    end else if (pick < 95) begin
      return $urandom % 'h80;
    end
    return $urandom % 'h1000;
  endfunction

  function automatic logic [31:0] draw_data(int unsigned offset);
    if (offset / 4 == OffTapIndex / 4 && $urandom % 2 == 1) begin
      return 32'(TapCount - 3 + $urandom % 6) | ($urandom % 4 == 0 ? $urandom & ~32'h7f : 0);
    end
    if (offset / 4 == OffCommand / 4 && $urandom % 4 != 0) begin
      return 32'($urandom % 2) << ($urandom % 2);
    end
    return $urandom();
  endfunction

  function automatic logic [3:0] draw_strobe();
    return ($urandom % 2 == 1) ? 4'hf : 4'($urandom);
  endfunction

  // One APB transfer, setup then access until PREADY
  task automatic apb(input int unsigned offset, input logic write, input logic [31:0] data,
                     input logic [3:0] strobe);
    apb_req.paddr = 12'(offset);
    apb_req.pprot = 3'($urandom);
    apb_req.pwrite = write;
    apb_req.pwdata = data;
    apb_req.pstrb = write ? strobe : 4'h0;
    apb_req.psel = 1'b1;
    apb_req.penable = 1'b0;
    @(negedge clk);
    apb_req.penable = 1'b1;
    @(posedge clk);
    while (!apb_resp.pready) @(posedge clk);
    last_pslverr = apb_resp.pslverr;
    @(negedge clk);
    apb_req.psel = 1'b0;
    apb_req.penable = 1'b0;
    apb_req.paddr = 12'($urandom);
    apb_req.pwdata = $urandom();
  endtask

  task automatic apb_write(input int unsigned offset, input logic [31:0] data);
    apb(offset, 1'b1, data, 4'hf);
  endtask

  task automatic apb_read(input int unsigned offset, output logic [31:0] data);
    apb(offset, 1'b0, 32'h0, 4'h0);
    data = last_read;
  endtask

  task automatic expect_read(input int unsigned offset, input logic [31:0] value,
                             input string what);
    logic [31:0] data;
    apb_read(offset, data);
    if (data !== value) fail($sformatf("%s: 0x%08h, expected 0x%08h", what, data, value));
  endtask

  task automatic expect_write_error(input int unsigned offset, input string what);
    logic [31:0] held;
    apb_read(offset, held);
    apb(offset, 1'b1, ~held, 4'hf);
    if (last_pslverr !== 1'b1) fail($sformatf("%s: write answered without PSLVERR", what));
    expect_read(offset, held, what);
  endtask

  task automatic send_report(input logic shift, input logic measured, input logic [31:0] centroids);
    @(negedge clk);
    draw_sideband(100, 0, 0);
    report.shift = shift;
    report.measured = measured;
    {report.centroid_y, report.centroid_x} = centroids;
    @(negedge clk);
    report_valid = 1'b0;
  endtask

  task automatic quiet_sideband();
    report_valid = 1'b0;
    pending = 1'b0;
    window.settings.freeze = 1'b0;
  endtask

  task automatic do_reset(int unsigned cycles);
    rst_n = 1'b0;
    resets++;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    int unsigned seed;
    logic [31:0] data;

    // Seed from +seed=N if given
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    #1 rst_n = 1'b0;
    model_reset();
    for (int w = 0; w < Words; w++) begin
      reads[w]  = 0;
      writes[w] = 0;
    end
    apb_req = '0;
    draw_sideband(0, 0, 0);
    quiet_sideband();

    // Reset, with an access waiting on PREADY
    repeat (3) @(negedge clk);
    apb_req.psel  = 1'b1;
    apb_req.paddr = 12'(OffId);
    @(negedge clk);
    apb_req.penable = 1'b1;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    if (apb_resp.pready !== 1'b0) fail("PREADY high in the first edge after reset");
    @(posedge clk);
    if (apb_resp.pready !== 1'b1 || apb_resp.prdata !== 32'h4551_5510)
      fail("held access after reset");
    @(negedge clk);
    apb_req = '0;

    // Reset values
    for (int unsigned i = 0; i < MappedCount; i++) begin
      apb_read(Mapped[i], data);
    end
    expect_read(OffCtrl, 32'h30, "CTRL reset");
    expect_read(OffCentre, 32'h0406, "CENTRE reset");
    expect_read(OffShiftCount, 32'h0, "SHIFT_COUNT reset");
    expect_read(OffCentroid, 32'h0, "CENTROID reset");
    expect_read(OffR2, 32'h0b9a_0fd2, "R2 reset");
    expect_read(OffStep, 32'h0200_0404, "STEP reset");
    expect_read(OffRing, 32'h0c1c_044c, "RING reset");

    // All registers with all strobe patterns
    for (int unsigned i = 0; i < MappedCount; i++) begin
      for (int unsigned s = 0; s < 16; s++) begin
        apb(Mapped[i], 1'b1, $urandom(), 4'(s));
        apb_read(Mapped[i], data);
        if (Mapped[i] != OffCommand) apb(Mapped[i], 1'b1, 32'hffff_ffff, 4'(s));
        apb_read(Mapped[i], data);
      end
      apb(Mapped[i], 1'b1, 32'h0, 4'hf);
      apb_read(Mapped[i], data);
    end

    // Unmapped words in and around the map
    for (int unsigned offset = 0; offset < 'h80; offset += 4) begin
      apb(offset, 1'b1, $urandom(), 4'hf);
      apb_read(offset, data);
    end
    apb('hffc, 1'b0, 0, 0);
    apb('h800 | OffCtrl, 1'b1, 0, 4'hf);

    // CENTRE readback with small limits, and CTRL.CENTRE alone
    apb_write(OffCentre, 32'hffff_ffff);
    expect_read(OffCentre, 32'h3f3f, "CENTRE all ones");
    for (int unsigned limit = 0; limit < 8; limit++) begin
      apb_write(OffCentre, 32'((limit << 8) | (7 - limit)));
      expect_read(OffCentre, 32'((limit << 8) | (7 - limit)), "CENTRE small limits");
      if (settings.centre_tc !== 6'(7 - limit) || settings.centre_td !== 6'(limit))
        fail("CENTRE limits not passed on as written");
    end
    apb(OffCentre, 1'b1, 32'h0000_2a15, 4'h2);
    expect_read(OffCentre, 32'h2a00, "CENTRE with the TD strobe alone");
    apb_write(OffCtrl, 32'h20);
    expect_read(OffCtrl, 32'h20, "CTRL.CENTRE alone");
    if (settings.centre !== 1'b1 || settings.xy_align !== 1'b0) fail("CTRL.CENTRE not passed on");
    apb_write(OffCtrl, 32'h1f);
    if (settings.centre !== 1'b0) fail("CTRL.CENTRE not cleared");

    // Writes to SHIFT_COUNT and CENTROID are refused
    send_report(1'b1, 1'b1, 32'h8001_7fff);
    expect_read(OffShiftCount, 32'h1, "SHIFT_COUNT after one move");
    expect_read(OffCentroid, 32'h8001_7fff, "CENTROID loaded");
    expect_write_error(OffShiftCount, "SHIFT_COUNT write");
    expect_write_error(OffCentroid, "CENTROID write");

    // CENTROID holds on a report of a frozen window, and CLEAR leaves it
    send_report(1'b0, 1'b0, 32'h1234_5678);
    expect_read(OffCentroid, 32'h8001_7fff, "CENTROID after a report with measured low");
    send_report(1'b1, 1'b1, 32'hff00_0100);
    expect_read(OffCentroid, 32'hff00_0100, "CENTROID after a measured report");
    expect_read(OffShiftCount, 32'h2, "SHIFT_COUNT after two moves");
    apb_write(OffCommand, 32'h2);
    expect_read(OffCentroid, 32'hff00_0100, "CENTROID after CLEAR");
    expect_read(OffShiftCount, 32'h0, "SHIFT_COUNT after CLEAR");
    apb_write(OffCtrl, 32'h30);

    // Tap writes refused by freeze, by pending and by index, and taken
    apb_write(OffCtrl, 32'h18);
    for (int unsigned index = 0; index < 128; index += (index < TapCount + 4) ? 1 : 7) begin
      apb_write(OffTapIndex, index);
      for (int unsigned c = 0; c < 4; c++) begin
        window.settings.freeze = c[0];
        pending = c[1];
        tap_rdata = cplx_acc_t'({$urandom(), $urandom()} >> 16);
        apb(OffTapRe, 1'b1, $urandom(), draw_strobe());
        apb(OffTapIm, 1'b1, $urandom(), draw_strobe());
        apb_read(OffTapRe, data);
        apb_read(OffTapIm, data);
      end
    end
    quiet_sideband();

    // CLEAR in the cycle of a report
    for (int unsigned round = 0; round < 16; round++) begin
      repeat (3) begin
        @(negedge clk);
        draw_sideband(100, 0, 0);
        report.los = 1'b1;
        report.reload = 1'b1;
        report.reinit = 1'b1;
        report.shift = 1'b1;
        @(negedge clk);
        report_valid = 1'b0;
      end
      apb_req.paddr  = 12'(OffCommand);
      apb_req.pwrite = 1'b1;
      apb_req.pwdata = 32'h2 | 32'(round[0]);
      apb_req.pstrb  = 4'h1;
      apb_req.psel   = 1'b1;
      @(negedge clk);
      apb_req.penable = 1'b1;
      report_valid = 1'b1;
      report.los = round[0];
      report.reload = round[1];
      report.reinit = round[2];
      report.shift = round[3];
      @(negedge clk);
      apb_req = '0;
      report_valid = 1'b0;
      expect_read(OffLosCount, 32'(round[0]), "LOS_COUNT after CLEAR with a report");
      expect_read(OffReloadCount, 32'(round[1]), "RELOAD_COUNT after CLEAR with a report");
      expect_read(OffDegenCount, 32'(round[2]), "DEGEN_COUNT after CLEAR with a report");
      expect_read(OffShiftCount, 32'(round[3]), "SHIFT_COUNT after CLEAR with a report");
      expect_read(OffWindowCount, 32'd1, "WINDOW_COUNT after CLEAR with a report");
    end

    // CLEAR with a low strobe does nothing
    @(negedge clk);
    draw_sideband(100, 0, 0);
    @(negedge clk);
    report_valid = 1'b0;
    apb(OffCommand, 1'b1, 32'h3, 4'he);
    expect_read(OffWindowCount, 32'd2, "WINDOW_COUNT after a CLEAR without strobe");

    // Saturation of the event counters
    @(negedge clk);
    report_valid = 1'b1;
    report.los = 1'b1;
    report.reload = 1'b1;
    report.reinit = 1'b1;
    report.shift = 1'b1;
    repeat (SaturationReports) @(negedge clk);
    report_valid = 1'b0;
    expect_read(OffLosCount, 32'hffff, "LOS_COUNT saturated");
    expect_read(OffReloadCount, 32'hffff, "RELOAD_COUNT saturated");
    expect_read(OffDegenCount, 32'hffff, "DEGEN_COUNT saturated");
    expect_read(OffShiftCount, 32'hffff, "SHIFT_COUNT saturated");
    expect_read(OffWindowCount, 32'(SaturationReports + 2), "WINDOW_COUNT past 2^16");
    apb_write(OffCommand, 32'h2);
    expect_read(OffLosCount, 32'h0, "LOS_COUNT cleared");
    expect_read(OffShiftCount, 32'h0, "SHIFT_COUNT cleared");
    expect_read(OffWindowCount, 32'h0, "WINDOW_COUNT cleared");

    // Random traffic, with resets in the middle of transfers
    for (int unsigned cycle = 0; cycle < RandomCycles; cycle++) begin
      int unsigned offset;
      logic write;
      draw_sideband(30, 60, 30);
      if (cycle % 9973 == 9972) begin
        fork
          do_reset(1 + $urandom % 3);
        join_none
      end
      offset = draw_offset();
      write  = 1'($urandom());
      if ($urandom % 8 == 0) begin
        // Free phases, which the register file must ignore outside the access phase
        apb_req.paddr = 12'(offset);
        apb_req.pprot = 3'($urandom());
        apb_req.psel = 1'($urandom());
        apb_req.penable = 1'($urandom());
        apb_req.pwrite = 1'($urandom());
        apb_req.pwdata = draw_data(offset);
        apb_req.pstrb = 4'($urandom());
        @(negedge clk);
        apb_req = '0;
      end else begin
        apb(offset, write, draw_data(offset), draw_strobe());
      end
    end
    apb_req = '0;
    repeat (4) @(negedge clk);

    $display("tap writes taken %0d, refused by freeze %0d, by pending %0d, by index %0d",
             tap_taken, refused_freeze, refused_pending, refused_index);
    $display("unmapped %0d, read-only writes %0d, partial strobes %0d, CLEAR with report %0d",
             unmapped_errors, read_only_errors, strobe_partial, clear_with_report);
    $display("reports that loaded CENTROID %0d, that left it %0d", centroid_loads, centroid_holds);
    for (int unsigned i = 0; i < MappedCount; i++) begin
      if (reads[Mapped[i]/4] < 20 || writes[Mapped[i]/4] < 20) begin
        fail($sformatf(
             "register 0x%03h seen in %0d reads and %0d writes",
             Mapped[i],
             reads[Mapped[i]/4],
             writes[Mapped[i]/4]
             ));
      end
    end
    if (tap_taken < 100 || refused_freeze < 100 || refused_pending < 100 || refused_index < 100 ||
        unmapped_errors < 100 || read_only_errors < 100 || strobe_partial < 100 ||
        clear_with_report < 8 || resets < 5 || centroid_loads < 100 || centroid_holds < 100) begin
      fail("too little traffic of some kind");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d mismatches", errors);
    end
    $finish;
  end

endmodule
