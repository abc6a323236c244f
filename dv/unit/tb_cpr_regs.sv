// Unit testbench of cpr_regs
module tb_cpr_regs #(
    parameter int unsigned Lanes = 48
);

  import cpr_pkg::*;
  import cpr_beat_pkg::*;

  localparam cpr_cfg_t Cfg = '{
      lanes: Lanes,
      d_max: (Lanes > 16) ? 16 : Lanes - 1,
      gap_slack: 2,
      k_delay: 18
  };

  typedef logic [ApbAddrWidth-1:0] addr_t;

  localparam addr_t AddrId = 'h000;
  localparam addr_t AddrCtrl = 'h004;
  localparam addr_t AddrStatus = 'h008;
  localparam addr_t AddrMode = 'h010;
  localparam addr_t AddrEst = 'h014;
  localparam addr_t AddrDelta = 'h018;
  localparam addr_t AddrFreq = 'h01c;
  localparam addr_t AddrRingInner = 'h020;
  localparam addr_t AddrRingOuter = 'h024;
  localparam addr_t AddrQam = 'h028;
  localparam addr_t AddrSignal = 'h02c;
  localparam addr_t AddrMspeWindow = 'h030;
  localparam addr_t AddrSlipCount = 'h040;
  localparam addr_t AddrPilotErrors = 'h044;
  localparam addr_t AddrMspeNum = 'h048;
  localparam addr_t AddrMspeDen = 'h04c;
  localparam addr_t AddrMspePilots = 'h050;
  localparam addr_t AddrDeltaNow = 'h054;

  // Writable bits and reset values
  localparam logic [31:0] MaskMode = 32'h0000_0013;
  localparam logic [31:0] MaskEst = 32'h0000_0f1f;
  localparam logic [31:0] MaskDelta = 32'h003f_ffff;
  localparam logic [31:0] MaskFreq = 32'h0000_0171;
  localparam logic [31:0] MaskRing = 32'h0001_ffff;
  localparam logic [31:0] MaskQam = 32'h0000_7f07;
  localparam logic [31:0] MaskSignal = 32'h0000_ffff;
  localparam logic [31:0] MaskBeta = 32'h000f_ffff;
  localparam logic [31:0] MaskPilot = 32'h0000_000f;
  localparam logic [31:0] MaskWindow = 32'h0000_000f;
  localparam logic [31:0] ResetWindow = 32'd8;
  localparam logic [31:0] ResetEst = 32'h0000_0800;
  localparam logic [31:0] ResetRingInner = 32'd5400;
  localparam logic [31:0] ResetRingOuter = 32'd12600;
  localparam logic [31:0] ResetQam = 32'h0000_1e06;
  localparam logic [31:0] ResetSignal = 32'd16;

  localparam logic [31:0] Apply = 32'h1;
  localparam logic [31:0] Cancel = 32'h2;
  localparam logic [31:0] Restart = 32'h4;
  localparam logic [31:0] Clear = 32'h8;
  localparam logic [31:0] CtrlReserved = 32'hffff_fff0;
  localparam logic [31:0] StatusPending = 32'h2;
  localparam logic [31:0] StatusPendingTagged = 32'h6;
  localparam logic [31:0] StatusSignal = 32'h8;
  localparam logic [31:0] StatusRestart = 32'h10;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  apb_req_t req = '0;
  apb_resp_t resp;
  settings_t settings;
  coef_t [Lanes-1:0] beta;
  logic apply_request;
  logic apply_tagged = 1'b0;
  logic apply_done = 1'b0;
  logic sync = 1'b0;
  logic signal = 1'b0;
  logic restart_request;
  logic restart_tagged = 1'b0;
  logic signed [DeltaWidth-1:0] delta = '0;
  logic monitor_clear;
  logic [WindowWidth-1:0] mspe_window;
  logic mspe_window_write;
  logic [MonitorCountWidth-1:0] slip_count = '0;
  logic [MonitorCountWidth-1:0] pilot_error_count = '0;
  logic [MspeWidth-1:0] mspe_num = '0;
  logic [MspeWidth-1:0] mspe_den = '0;
  logic [MonitorCountWidth-1:0] mspe_pilots = '0;

  int clear_pulses = 0;
  int window_pulses = 0;

  int errors = 0;
  int accesses = 0;

  cpr_regs #(
      .CFG(Cfg),
      .apb_req_t(apb_req_t),
      .apb_resp_t(apb_resp_t)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .apb_req_i(req),
      .apb_resp_o(resp),
      .settings_o(settings),
      .beta_o(beta),
      .apply_request_o(apply_request),
      .apply_tagged_i(apply_tagged),
      .apply_done_i(apply_done),
      .sync_i(sync),
      .signal_i(signal),
      .restart_request_o(restart_request),
      .restart_tagged_i(restart_tagged),
      .delta_i(delta),
      .monitor_clear_o(monitor_clear),
      .mspe_window_o(mspe_window),
      .mspe_window_write_o(mspe_window_write),
      .slip_count_i(slip_count),
      .pilot_error_count_i(pilot_error_count),
      .mspe_num_i(mspe_num),
      .mspe_den_i(mspe_den),
      .mspe_pilots_i(mspe_pilots)
  );

  always #5 clk = ~clk;

  // Pulses to the monitors, each one cycle long and only in the access phase of a write
  always @(posedge clk) begin
    if (rst_n) begin
      if (monitor_clear === 1'b1) begin
        clear_pulses++;
        if (!(req.psel && req.penable && req.pwrite && req.paddr[ApbAddrWidth-1:2] == AddrCtrl[ApbAddrWidth-1:2]))
          fail("CLEAR pulse outside a CTRL write");
      end
      if (mspe_window_write === 1'b1) begin
        window_pulses++;
        if (!(req.psel && req.penable && req.pwrite &&
              req.paddr[ApbAddrWidth-1:2] == AddrMspeWindow[ApbAddrWidth-1:2]))
          fail("window pulse outside an MSPE_WINDOW write");
      end
      if (monitor_clear !== 1'b0 && monitor_clear !== 1'b1) fail("CLEAR pulse unknown");
      if (mspe_window_write !== 1'b0 && mspe_window_write !== 1'b1) fail("window pulse unknown");
    end
  end

  function automatic addr_t beta_addr(int j);
    return addr_t'('h100 + 4 * (j - 1));
  endfunction

  function automatic addr_t pilot_addr(int i);
    return addr_t'('h200 + 4 * i);
  endfunction

  task automatic fail(string what);
    errors++;
    $display("%0t ERROR %s", $time, what);
  endtask

  // One APB4 transfer, with optional pulses on the apply inputs during the access phase
  task automatic access (bit write, addr_t addr, logic [31:0] data, logic [3:0] strb,
                         output logic [31:0] rdata, output logic slverr,
                         input bit tag_in_access = 0, input bit done_in_access = 0,
                         input bit restart_tag_in_access = 0);
    req.psel = 1'b1;
    req.penable = 1'b0;
    req.pwrite = write;
    req.paddr = addr;
    req.pwdata = data;
    req.pstrb = write ? strb : 4'h0;
    req.pprot = 3'($urandom);
    @(posedge clk);
    #1;
    req.penable = 1'b1;
    apply_tagged = tag_in_access;
    apply_done = done_in_access;
    restart_tagged = restart_tag_in_access;
    #1;
    while (resp.pready !== 1'b1) begin
      @(posedge clk);
      #1;
    end
    rdata  = resp.prdata;
    slverr = resp.pslverr;
    @(posedge clk);
    #1;
    apply_tagged = 1'b0;
    apply_done = 1'b0;
    restart_tagged = 1'b0;
    req.psel = 1'b0;
    req.penable = 1'b0;
    accesses++;
    #1;
    if (resp.pslverr !== 1'b0 || resp.prdata !== '0) fail("response outside the access phase");
  endtask

  task automatic write_expect(addr_t addr, logic [31:0] data, logic expected_error,
                              logic [3:0] strb = 4'hf, bit tag_in_access = 0,
                              bit restart_tag_in_access = 0);
    logic [31:0] rdata;
    logic slverr;
    access (1'b1, addr, data, strb, rdata, slverr, tag_in_access, 0, restart_tag_in_access);
    if (slverr !== expected_error) begin
      fail($sformatf("write %h to %h: PSLVERR %b, expected %b", data, addr, slverr, expected_error
           ));
    end
  endtask

  task automatic read_expect(addr_t addr, logic [31:0] expected, logic expected_error = 1'b0);
    logic [31:0] rdata;
    logic slverr;
    access (1'b0, addr, '0, '0, rdata, slverr);
    if (slverr !== expected_error) begin
      fail($sformatf("read %h: PSLVERR %b, expected %b", addr, slverr, expected_error));
    end
    if (!expected_error && rdata !== expected) begin
      fail($sformatf("read %h: %h, expected %h", addr, rdata, expected));
    end
  endtask

  task automatic check_freq(logic loop_enable, logic [2:0] loop_gain, logic keep_delta,
                            string what);
    if (settings.loop_enable !== loop_enable || settings.loop_gain !== loop_gain ||
        settings.keep_delta !== keep_delta) begin
      fail(what);
    end
  endtask

  task automatic pulse_tagged();
    if (apply_request !== 1'b1) fail("tagging without a request");
    apply_tagged = 1'b1;
    @(posedge clk);
    #1;
    apply_tagged = 1'b0;
    if (apply_request !== 1'b0) fail("request still high after tagging");
  endtask

  task automatic pulse_restart_tagged();
    if (restart_request !== 1'b1) fail("restart tagging without a request");
    restart_tagged = 1'b1;
    @(posedge clk);
    #1;
    restart_tagged = 1'b0;
    if (restart_request !== 1'b0) fail("restart request still high after tagging");
  endtask

  task automatic pulse_done();
    apply_done = 1'b1;
    @(posedge clk);
    #1;
    apply_done = 1'b0;
  endtask

  task automatic reset_checks();
    logic [31:0] rdata;
    logic slverr;
    // An access held in reset completes in the first cycle after it
    req.psel = 1'b1;
    req.penable = 1'b0;
    req.pwrite = 1'b0;
    req.paddr = AddrId;
    @(posedge clk);
    #1;
    req.penable = 1'b1;
    repeat (3) begin
      @(posedge clk);
      #1;
      if (resp.pready !== 1'b0) fail("PREADY high in reset");
    end
    rst_n = 1'b1;
    if (resp.pready !== 1'b0) fail("PREADY high before the first edge");
    @(posedge clk);
    #1;
    if (resp.pready !== 1'b1) fail("PREADY low after the first edge");
    if (resp.prdata !== 32'h4350_5210 || resp.pslverr !== 1'b0) fail("held access after reset");
    @(posedge clk);
    #1;
    req.psel = 1'b0;
    req.penable = 1'b0;
  endtask

  task automatic reset_values();
    read_expect(AddrId, 32'h4350_5210);
    read_expect(AddrCtrl, 32'h0);
    read_expect(AddrStatus, 32'h0);
    read_expect(AddrMode, 32'h0);
    read_expect(AddrEst, ResetEst);
    read_expect(AddrDelta, 32'h0);
    read_expect(AddrFreq, 32'h0);
    read_expect(AddrRingInner, ResetRingInner);
    read_expect(AddrRingOuter, ResetRingOuter);
    read_expect(AddrQam, ResetQam);
    read_expect(AddrSignal, ResetSignal);
    read_expect(AddrMspeWindow, ResetWindow);
    read_expect(AddrSlipCount, 32'h0);
    read_expect(AddrPilotErrors, 32'h0);
    read_expect(AddrMspeNum, 32'h0);
    read_expect(AddrMspeDen, 32'h0);
    read_expect(AddrMspePilots, 32'h0);
    read_expect(AddrDeltaNow, 32'h0);
    for (int j = 1; j <= Lanes; j++) read_expect(beta_addr(j), 32'h0);
    for (int i = 0; i < PilotTableDepth; i++) read_expect(pilot_addr(i), 32'h0);
    if (settings !== SettingsReset) fail("settings after reset");
    if (settings.mod_16qam !== 1'b0 || settings.differential !== 1'b0) fail("MODE after reset");
    check_freq(1'b0, 3'd0, 1'b0, "FREQ after reset");
    if (settings.ring_inner !== 17'd5400 || settings.ring_outer !== 17'd12600)
      fail("ring thresholds after reset");
    if (settings.outer_shift !== 3'd6 || settings.slice_threshold !== 7'd30)
      fail("QAM after reset");
    if (settings.signal_threshold !== 16'd16) fail("SIGNAL after reset");
    if (beta !== '0) fail("beta after reset");
    if (apply_request !== 1'b0) fail("request after reset");
    if (restart_request !== 1'b0) fail("restart request after reset");
    if (mspe_window !== WindowWidth'(8)) fail("window after reset");
    if (clear_pulses != 0 || window_pulses != 0) fail("monitor pulses after reset");
  endtask

  task automatic read_write();
    sync = 1'b1;
    read_expect(AddrStatus, 32'h1);
    signal = 1'b1;
    read_expect(AddrStatus, 32'h1 | StatusSignal);
    sync = 1'b0;
    read_expect(AddrStatus, StatusSignal);
    write_expect(AddrStatus, 32'h0, 1'b0);
    read_expect(AddrStatus, StatusSignal);
    signal = 1'b0;
    read_expect(AddrStatus, 32'h0);

    // Reserved bits read as zero
    write_expect(AddrMode, 32'hffff_ffff, 1'b0);
    read_expect(AddrMode, MaskMode);
    if (settings.pilot_spacing_64 !== 1'b1 || settings.mod_16qam !== 1'b1 ||
        settings.differential !== 1'b1) begin
      fail("MODE fields");
    end
    write_expect(AddrEst, 32'hffff_ffff, 1'b0);
    read_expect(AddrEst, 32'h0000_0f1f);
    if (settings.lag !== 5'd31 || settings.u_shift !== 4'd15) fail("EST fields");
    write_expect(AddrDelta, 32'hffff_ffff, 1'b0);
    read_expect(AddrDelta, 32'h003f_ffff);
    if (settings.delta !== -22'sd1) fail("DELTA field");
    write_expect(beta_addr(1), 32'hffff_ffff, 1'b0);
    read_expect(beta_addr(1), MaskBeta);
    write_expect(pilot_addr(63), 32'hffff_ffff, 1'b0);
    read_expect(pilot_addr(63), 32'h0000_000f);
    write_expect(AddrFreq, 32'hffff_ffff, 1'b0);
    read_expect(AddrFreq, MaskFreq);
    check_freq(1'b1, 3'd7, 1'b1, "FREQ fields");
    write_expect(AddrRingInner, 32'hffff_ffff, 1'b0);
    read_expect(AddrRingInner, MaskRing);
    write_expect(AddrRingOuter, 32'hffff_ffff, 1'b0);
    read_expect(AddrRingOuter, MaskRing);
    if (settings.ring_inner !== 17'h1_ffff || settings.ring_outer !== 17'h1_ffff)
      fail("ring threshold fields");
    write_expect(AddrQam, 32'hffff_ffff, 1'b0);
    read_expect(AddrQam, MaskQam);
    if (settings.outer_shift !== 3'd7 || settings.slice_threshold !== 7'h7f) fail("QAM fields");
    write_expect(AddrSignal, 32'hffff_ffff, 1'b0);
    read_expect(AddrSignal, MaskSignal);
    if (settings.signal_threshold !== 16'hffff) fail("SIGNAL field");

    // Each field on its own, with neighbours clear
    write_expect(AddrMode, 32'h0000_0001, 1'b0);
    if (settings.mod_16qam !== 1'b1 || settings.differential !== 1'b0 ||
        settings.pilot_spacing_64 !== 1'b0) begin
      fail("MODE.MOD alone");
    end
    write_expect(AddrMode, 32'h0000_0002, 1'b0);
    if (settings.mod_16qam !== 1'b0 || settings.differential !== 1'b1 ||
        settings.pilot_spacing_64 !== 1'b0) begin
      fail("MODE.DIFF alone");
    end
    write_expect(AddrFreq, 32'h0000_0050, 1'b0);
    read_expect(AddrFreq, 32'h0000_0050);
    check_freq(1'b0, 3'd5, 1'b0, "FREQ.GAIN alone");
    write_expect(AddrFreq, 32'h0000_0101, 1'b0);
    check_freq(1'b1, 3'd0, 1'b1, "FREQ.LOOP and KEEP_DELTA");
    write_expect(AddrRingInner, 32'h0001_2345, 1'b0);
    write_expect(AddrRingOuter, 32'h0000_abcd, 1'b0);
    read_expect(AddrRingInner, 32'h0001_2345);
    read_expect(AddrRingOuter, 32'h0000_abcd);
    if (settings.ring_inner !== 17'h1_2345 || settings.ring_outer !== 17'h0_abcd)
      fail("ring thresholds swapped or truncated");
    write_expect(AddrQam, 32'h0000_5a03, 1'b0);
    read_expect(AddrQam, 32'h0000_5a03);
    if (settings.outer_shift !== 3'd3 || settings.slice_threshold !== 7'h5a)
      fail("QAM fields apart");
    write_expect(AddrSignal, 32'h0000_beef, 1'b0);
    read_expect(AddrSignal, 32'h0000_beef);
    if (settings.signal_threshold !== 16'hbeef) fail("SIGNAL value");

    // Distinct values in every table entry
    for (int j = 1; j <= Lanes; j++) write_expect(beta_addr(j), 32'(1000 * j + 7), 1'b0);
    for (int i = 0; i < PilotTableDepth; i++)
      write_expect(pilot_addr(i), 32'((i * 7 + 3) % 16), 1'b0);
    for (int j = 1; j <= Lanes; j++) begin
      read_expect(beta_addr(j), 32'(1000 * j + 7));
      if (beta[j-1] !== coef_t'(1000 * j + 7)) fail($sformatf("beta_o[%0d]", j - 1));
    end
    for (int i = 0; i < PilotTableDepth; i++) begin
      read_expect(pilot_addr(i), 32'((i * 7 + 3) % 16));
      if (settings.pilot_table[i].x !== 2'((i * 7 + 3) % 4) ||
          settings.pilot_table[i].y !== 2'(((i * 7 + 3) % 16) / 4)) begin
        fail($sformatf("pilot_table[%0d]", i));
      end
    end

    // The two low address bits are ignored
    read_expect(AddrMode | 'h3, 32'h0000_0002);
    read_expect(AddrSignal | 'h1, 32'h0000_beef);

    // ID and STATUS ignore writes, CTRL reads zero
    write_expect(AddrId, 32'h0, 1'b0);
    read_expect(AddrId, 32'h4350_5210);
    write_expect(AddrStatus, 32'hffff_ffff, 1'b0);
    read_expect(AddrStatus, 32'h0);
    read_expect(AddrCtrl, 32'h0);
  endtask

  task automatic strobes();
    write_expect(AddrDelta, 32'h0, 1'b0);
    write_expect(AddrDelta, 32'h00ab_cdef, 1'b0, 4'b0101);
    read_expect(AddrDelta, 32'h002b_00ef);
    write_expect(AddrDelta, 32'h1122_3344, 1'b0, 4'b0010);
    read_expect(AddrDelta, 32'h002b_33ef);
    write_expect(AddrDelta, 32'hffff_ffff, 1'b0, 4'b0000);
    read_expect(AddrDelta, 32'h002b_33ef);

    write_expect(AddrEst, 32'h0000_0000, 1'b0);
    write_expect(AddrEst, 32'h0000_0a1f, 1'b0, 4'b0001);
    read_expect(AddrEst, 32'h0000_001f);
    write_expect(AddrEst, 32'h0000_0a00, 1'b0, 4'b0010);
    read_expect(AddrEst, 32'h0000_0a1f);

    write_expect(beta_addr(2), 32'h0001_2345, 1'b0);
    write_expect(beta_addr(2), 32'hffff_ffff, 1'b0, 4'b1000);
    read_expect(beta_addr(2), 32'h0001_2345);
    write_expect(beta_addr(2), 32'h00fe_0000, 1'b0, 4'b0100);
    read_expect(beta_addr(2), 32'h000e_2345);

    write_expect(AddrMode, 32'hffff_ffff, 1'b0);
    write_expect(AddrMode, 32'h0, 1'b0, 4'b1110);
    read_expect(AddrMode, MaskMode);
    write_expect(AddrMode, 32'h0, 1'b0, 4'b0001);
    read_expect(AddrMode, 32'h0);

    write_expect(pilot_addr(5), 32'h0000_0009, 1'b0, 4'b0001);
    read_expect(pilot_addr(5), 32'h0000_0009);
    write_expect(pilot_addr(5), 32'h0000_0006, 1'b0, 4'b1110);
    read_expect(pilot_addr(5), 32'h0000_0009);

    // Every byte lane of every shadowed register on its own
    byte_lanes(AddrMode, MaskMode);
    byte_lanes(AddrEst, MaskEst);
    byte_lanes(AddrDelta, MaskDelta);
    byte_lanes(AddrFreq, MaskFreq);
    byte_lanes(AddrRingInner, MaskRing);
    byte_lanes(AddrRingOuter, MaskRing);
    byte_lanes(AddrQam, MaskQam);
    byte_lanes(AddrSignal, MaskSignal);
    byte_lanes(beta_addr(Lanes), MaskBeta);
    byte_lanes(pilot_addr(17), MaskPilot);
    write_expect(beta_addr(Lanes), 32'(1000 * Lanes + 7), 1'b0);
    write_expect(pilot_addr(17), 32'((17 * 7 + 3) % 16), 1'b0);
  endtask

  // Sets and then clears one byte lane at a time, and leaves the register at zero
  task automatic byte_lanes(addr_t addr, logic [31:0] mask);
    logic [31:0] expected;
    write_expect(addr, 32'h0, 1'b0);
    read_expect(addr, 32'h0);
    expected = '0;
    for (int b = 0; b < 4; b++) begin
      write_expect(addr, 32'hffff_ffff, 1'b0, 4'(1 << b));
      expected[8*b+:8] = mask[8*b+:8];
      read_expect(addr, expected);
    end
    for (int b = 0; b < 4; b++) begin
      write_expect(addr, 32'h0, 1'b0, 4'(1 << b));
      expected[8*b+:8] = '0;
      read_expect(addr, expected);
    end
    write_expect(addr, 32'ha5c3_5a3c, 1'b0, 4'b1001);
    read_expect(addr, 32'ha500_003c & mask);
    write_expect(addr, 32'h5a3c_a5c3, 1'b0, 4'b0110);
    read_expect(addr, 32'ha53c_a53c & mask);
    write_expect(addr, 32'h0, 1'b0);
  endtask

  task automatic unmapped();
    addr_t holes[$];
    settings_t settings_before;
    coef_t [Lanes-1:0] beta_before;
    holes = '{
        'h00c,
        'h034,
        'h038,
        'h03c,
        'h058,
        'h05c,
        'h0fc,
        beta_addr(Lanes + 1),
        'h1bc,
        'h1c0,
        'h1fc,
        'h300,
        'h3fc,
        'h800,
        'hffc
    };
    settings_before = settings;
    beta_before = beta;
    foreach (holes[h]) begin
      if (holes[h] >= 'h100 && holes[h] < beta_addr(Lanes + 1)) continue;
      read_expect(holes[h], 32'h0, 1'b1);
      write_expect(holes[h], 32'hffff_ffff, 1'b1);
    end
    if (settings !== settings_before || beta !== beta_before)
      fail("unmapped write changed a setting");
    if (apply_request !== 1'b0) fail("unmapped write started an APPLY");
    if (restart_request !== 1'b0) fail("unmapped write started a RESTART");
    if (clear_pulses != 0 || window_pulses != 0) fail("unmapped write pulsed the monitors");
    if (mspe_window !== WindowWidth'(8)) fail("unmapped write changed the window");
    read_expect(beta_addr(Lanes), 32'(1000 * Lanes + 7));
  endtask

  task automatic apply_rules();
    settings_t settings_before;
    coef_t [Lanes-1:0] beta_before;

    // CTRL writes without the APPLY bit start nothing
    write_expect(AddrCtrl, 32'h0, 1'b0);
    read_expect(AddrStatus, 32'h0);
    if (apply_request !== 1'b0) fail("CTRL = 0 started an APPLY");
    write_expect(AddrCtrl, CtrlReserved, 1'b0);
    read_expect(AddrStatus, 32'h0);
    if (apply_request !== 1'b0) fail("unused CTRL bits started an APPLY");
    write_expect(AddrCtrl, 32'h0000_0100, 1'b0, 4'b0011);
    read_expect(AddrStatus, 32'h0);
    if (apply_request !== 1'b0) fail("CTRL bit 8 started an APPLY");
    write_expect(AddrCtrl, CtrlReserved | Cancel, 1'b0);
    read_expect(AddrStatus, 32'h0);
    if (apply_request !== 1'b0) fail("CTRL with CANCEL and unused bits started an APPLY");

    // APPLY, shadow writes refused, APPLY again has no effect, CANCEL withdraws
    write_expect(AddrMode, 32'h10, 1'b0);
    write_expect(AddrFreq, 32'h171, 1'b0);
    write_expect(AddrRingInner, 32'h0001_1111, 1'b0);
    write_expect(AddrRingOuter, 32'h0001_2222, 1'b0);
    write_expect(AddrQam, 32'h0000_3305, 1'b0);
    write_expect(AddrSignal, 32'h0000_4444, 1'b0);
    write_expect(AddrCtrl, Apply, 1'b0);
    if (apply_request !== 1'b1) fail("no request after APPLY");
    read_expect(AddrStatus, StatusPending);
    settings_before = settings;
    beta_before = beta;
    write_expect(AddrMode, 32'h0, 1'b1);
    write_expect(AddrEst, 32'h0, 1'b1);
    write_expect(AddrDelta, 32'h0, 1'b1);
    write_expect(AddrFreq, 32'h0, 1'b1);
    write_expect(AddrRingInner, 32'h0, 1'b1);
    write_expect(AddrRingOuter, 32'h0, 1'b1);
    write_expect(AddrQam, 32'h0, 1'b1);
    write_expect(AddrSignal, 32'h0, 1'b1);
    write_expect(AddrSignal, 32'h0, 1'b1, 4'b0001);
    write_expect(AddrQam, 32'h0, 1'b1, 4'b0010);
    write_expect(beta_addr(1), 32'h0, 1'b1);
    write_expect(beta_addr(Lanes), 32'h0, 1'b1);
    write_expect(pilot_addr(0), 32'h0, 1'b1);
    write_expect(pilot_addr(63), 32'h0, 1'b1);
    if (settings !== settings_before || beta !== beta_before)
      fail("refused write changed a setting");
    read_expect(AddrMode, 32'h10);
    read_expect(AddrFreq, 32'h171);
    read_expect(AddrRingInner, 32'h0001_1111);
    read_expect(AddrRingOuter, 32'h0001_2222);
    read_expect(AddrQam, 32'h0000_3305);
    read_expect(AddrSignal, 32'h0000_4444);
    write_expect(AddrCtrl, Apply, 1'b0);
    read_expect(AddrStatus, StatusPending);

    // Action bits clear or unused bits alone neither cancel nor restart
    write_expect(AddrCtrl, 32'h0, 1'b0);
    read_expect(AddrStatus, StatusPending);
    write_expect(AddrCtrl, CtrlReserved, 1'b0);
    read_expect(AddrStatus, StatusPending);
    if (apply_request !== 1'b1) fail("unused CTRL bits withdrew the request");
    write_expect(AddrCtrl, Cancel, 1'b0);
    read_expect(AddrStatus, 32'h0);
    if (apply_request !== 1'b0) fail("request after CANCEL");
    write_expect(AddrMode, 32'h0, 1'b0);

    // After tagging, CANCEL is refused and the APPLY completes
    write_expect(AddrCtrl, Apply, 1'b0);
    pulse_tagged();
    read_expect(AddrStatus, StatusPendingTagged);
    write_expect(AddrCtrl, Cancel, 1'b1);
    write_expect(AddrCtrl, Apply | Cancel, 1'b1);
    read_expect(AddrStatus, StatusPendingTagged);
    write_expect(AddrCtrl, Apply, 1'b0);
    write_expect(AddrMode, 32'h10, 1'b1);
    write_expect(AddrFreq, 32'h0, 1'b1);
    write_expect(AddrRingInner, 32'h0, 1'b1);
    write_expect(AddrRingOuter, 32'h0, 1'b1);
    write_expect(AddrQam, 32'h0, 1'b1);
    write_expect(AddrSignal, 32'h0, 1'b1);
    read_expect(AddrSignal, 32'h0000_4444);
    write_expect(AddrCtrl, 32'h0, 1'b0);
    read_expect(AddrStatus, StatusPendingTagged);
    // Without PSTRB[0] the action bits do nothing
    write_expect(AddrCtrl, Cancel, 1'b0, 4'b1110);
    read_expect(AddrStatus, StatusPendingTagged);
    pulse_done();
    read_expect(AddrStatus, 32'h0);
    if (apply_request !== 1'b0) fail("request after done");
    write_expect(AddrMode, 32'h10, 1'b0);
    write_expect(AddrSignal, 32'h0000_0020, 1'b0);
    read_expect(AddrSignal, 32'h0000_0020);

    // CANCEL in the cycle of the tagging beat loses
    write_expect(AddrCtrl, Apply, 1'b0);
    write_expect(AddrCtrl, Cancel, 1'b0, 4'hf, 1'b1);
    read_expect(AddrStatus, StatusPendingTagged);
    pulse_done();
    read_expect(AddrStatus, 32'h0);

    // CANCEL with nothing pending
    write_expect(AddrCtrl, Cancel, 1'b0);
    read_expect(AddrStatus, 32'h0);

    // APPLY with CANCEL is a CANCEL
    write_expect(AddrCtrl, Apply | Cancel, 1'b0);
    read_expect(AddrStatus, 32'h0);
    if (apply_request !== 1'b0) fail("APPLY with CANCEL started an APPLY");
    write_expect(AddrCtrl, Apply, 1'b0);
    write_expect(AddrCtrl, Apply | Cancel, 1'b0);
    read_expect(AddrStatus, 32'h0);

    // APPLY without PSTRB[0]
    write_expect(AddrCtrl, Apply, 1'b0, 4'b1110);
    read_expect(AddrStatus, 32'h0);
    if (apply_request !== 1'b0) fail("APPLY acted without PSTRB[0]");

    // An APPLY that is never tagged stays pending
    write_expect(AddrCtrl, Apply, 1'b0);
    repeat (50) @(posedge clk);
    #1;
    read_expect(AddrStatus, StatusPending);
    write_expect(AddrCtrl, Cancel, 1'b0);
    read_expect(AddrStatus, 32'h0);
  endtask

  // Read-only monitor registers follow their inputs, with reserved bits at zero
  task automatic monitor_registers();
    settings_t settings_before;
    coef_t [Lanes-1:0] beta_before;
    slip_count = 16'ha5c3;
    pilot_error_count = 16'h3c5a;
    mspe_num = 32'hdead_beef;
    mspe_den = 32'h8000_0001;
    mspe_pilots = 16'h8002;
    delta = 22'sh12345;
    read_expect(AddrSlipCount, 32'h0000_a5c3);
    read_expect(AddrPilotErrors, 32'h0000_3c5a);
    read_expect(AddrMspeNum, 32'hdead_beef);
    read_expect(AddrMspeDen, 32'h8000_0001);
    read_expect(AddrMspePilots, 32'h0000_8002);
    read_expect(AddrDeltaNow, 32'h0001_2345);
    read_expect(AddrSlipCount | 'h3, 32'h0000_a5c3);
    read_expect(AddrDeltaNow | 'h2, 32'h0001_2345);

    slip_count = '1;
    pilot_error_count = '1;
    mspe_num = '1;
    mspe_den = '1;
    mspe_pilots = '1;
    read_expect(AddrSlipCount, 32'h0000_ffff);
    read_expect(AddrPilotErrors, 32'h0000_ffff);
    read_expect(AddrMspeNum, 32'hffff_ffff);
    read_expect(AddrMspeDen, 32'hffff_ffff);
    read_expect(AddrMspePilots, 32'h0000_ffff);

    // DELTA_NOW is the 22-bit field of DELTA, without sign bits above it
    delta = -22'sd1;
    read_expect(AddrDeltaNow, 32'h003f_ffff);
    delta = -22'sd2097152;
    read_expect(AddrDeltaNow, 32'h0020_0000);
    delta = 22'sd2097151;
    read_expect(AddrDeltaNow, 32'h001f_ffff);
    delta = -22'sd3;
    read_expect(AddrDeltaNow, 32'h003f_fffd);

    // Writes are ignored and answered OKAY, as for ID and STATUS
    settings_before = settings;
    beta_before = beta;
    write_expect(AddrSlipCount, 32'h0, 1'b0);
    write_expect(AddrPilotErrors, 32'h0, 1'b0);
    write_expect(AddrMspeNum, 32'h0, 1'b0);
    write_expect(AddrMspeDen, 32'h0, 1'b0);
    write_expect(AddrMspePilots, 32'h0, 1'b0);
    write_expect(AddrDeltaNow, 32'h0, 1'b0);
    read_expect(AddrSlipCount, 32'h0000_ffff);
    read_expect(AddrMspeNum, 32'hffff_ffff);
    read_expect(AddrDeltaNow, 32'h003f_fffd);
    if (settings !== settings_before || beta !== beta_before)
      fail("monitor register write changed a setting");
    if (clear_pulses != 0 || window_pulses != 0) fail("monitor register write pulsed the monitors");
    if (restart_request !== 1'b0 || apply_request !== 1'b0)
      fail("monitor register write made a request");

    slip_count = '0;
    pilot_error_count = '0;
    mspe_num = '0;
    mspe_den = '0;
    mspe_pilots = '0;
    delta = '0;
  endtask

  // MSPE_WINDOW holds a 4-bit W with strobes, is not shadowed and pulses on every write
  task automatic window_register();
    int pulses;
    pulses = window_pulses;
    read_expect(AddrMspeWindow, ResetWindow);
    if (window_pulses != pulses) fail("MSPE_WINDOW read pulsed");
    write_expect(AddrMspeWindow, 32'hffff_ffff, 1'b0);
    read_expect(AddrMspeWindow, 32'h0000_000f);
    if (mspe_window !== 4'd15) fail("window 15");
    if (window_pulses != pulses + 1) fail("no single pulse on an MSPE_WINDOW write");
    write_expect(AddrMspeWindow, 32'hffff_fff0, 1'b0);
    read_expect(AddrMspeWindow, 32'h0);
    if (mspe_window !== 4'd0) fail("window 0");
    // A write that keeps the value still restarts the window
    write_expect(AddrMspeWindow, 32'h0, 1'b0);
    if (window_pulses != pulses + 3) fail("no pulse on an unchanging MSPE_WINDOW write");
    write_expect(AddrMspeWindow, 32'h0000_0005, 1'b0, 4'b1110);
    read_expect(AddrMspeWindow, 32'h0);
    write_expect(AddrMspeWindow, 32'hffff_ff0a, 1'b0, 4'b0001);
    read_expect(AddrMspeWindow, 32'h0000_000a);
    if (mspe_window !== 4'd10) fail("window 10");
    if (window_pulses != pulses + 5) fail("MSPE_WINDOW writes with partial strobes");
    byte_lanes(AddrMspeWindow, MaskWindow);
    read_expect(AddrMspeWindow | 'h1, 32'h0);

    // Other writes do not touch it
    pulses = window_pulses;
    write_expect(AddrMspeWindow, 32'h0000_0007, 1'b0);
    write_expect(AddrMode, 32'h0, 1'b0);
    write_expect(AddrCtrl, Clear | Restart, 1'b0);
    pulse_restart_tagged();
    write_expect(AddrSignal, 32'd16, 1'b0);
    if (window_pulses != pulses + 1) fail("pulse from a write elsewhere");
    read_expect(AddrMspeWindow, 32'h0000_0007);
    if (mspe_window !== 4'd7) fail("window changed by a write elsewhere");

    // Written while an APPLY is pending and after it is tagged
    write_expect(AddrCtrl, Apply, 1'b0);
    write_expect(AddrMspeWindow, 32'h0000_0003, 1'b0);
    read_expect(AddrMspeWindow, 32'h0000_0003);
    if (mspe_window !== 4'd3) fail("window written while APPLY pending");
    pulse_tagged();
    write_expect(AddrMspeWindow, 32'h0000_000c, 1'b0);
    read_expect(AddrMspeWindow, 32'h0000_000c);
    read_expect(AddrStatus, StatusPendingTagged);
    pulse_done();
    read_expect(AddrStatus, 32'h0);
    if (window_pulses != pulses + 3) fail("window writes around an APPLY");
    write_expect(AddrMspeWindow, ResetWindow, 1'b0);
  endtask

  // A RESTART is pending until tagged, a repeat while pending is dropped, and APPLY and CANCEL do not
  // affect it
  task automatic restart_rules();
    int clears;
    clears = clear_pulses;
    write_expect(AddrCtrl, Restart, 1'b0);
    if (restart_request !== 1'b1) fail("no restart request after RESTART");
    if (apply_request !== 1'b0) fail("RESTART started an APPLY");
    read_expect(AddrStatus, StatusRestart);
    repeat (20) @(posedge clk);
    #1;
    read_expect(AddrStatus, StatusRestart);
    pulse_restart_tagged();
    read_expect(AddrStatus, 32'h0);

    // A second RESTART while one is pending has no effect, so one tag ends both
    write_expect(AddrCtrl, Restart, 1'b0);
    write_expect(AddrCtrl, Restart, 1'b0);
    read_expect(AddrStatus, StatusRestart);
    pulse_restart_tagged();
    read_expect(AddrStatus, 32'h0);
    if (restart_request !== 1'b0) fail("repeated RESTART was kept");

    // A RESTART in the cycle of the tagging beat is one written while pending
    write_expect(AddrCtrl, Restart, 1'b0);
    write_expect(AddrCtrl, Restart, 1'b0, 4'hf, 1'b0, 1'b1);
    read_expect(AddrStatus, 32'h0);
    if (restart_request !== 1'b0) fail("RESTART in the tagging cycle was kept");

    // Needs PSTRB[0]
    write_expect(AddrCtrl, Restart, 1'b0, 4'b1110);
    read_expect(AddrStatus, 32'h0);
    write_expect(AddrCtrl, 32'hffff_ffff, 1'b0, 4'b1110);
    read_expect(AddrStatus, 32'h0);
    if (restart_request !== 1'b0) fail("RESTART acted without PSTRB[0]");
    write_expect(AddrCtrl, Restart, 1'b0, 4'b0001);
    read_expect(AddrStatus, StatusRestart);
    pulse_restart_tagged();

    // With APPLY, both start
    write_expect(AddrCtrl, Restart | Apply, 1'b0);
    read_expect(AddrStatus, StatusRestart | StatusPending);
    if (apply_request !== 1'b1 || restart_request !== 1'b1) fail("RESTART with APPLY");
    pulse_restart_tagged();
    read_expect(AddrStatus, StatusPending);
    if (apply_request !== 1'b1) fail("restart tag touched the APPLY");
    write_expect(AddrCtrl, Cancel, 1'b0);
    read_expect(AddrStatus, 32'h0);

    // With CANCEL of an untagged APPLY, the APPLY is withdrawn and the RESTART starts
    write_expect(AddrCtrl, Apply, 1'b0);
    write_expect(AddrCtrl, Restart | Cancel, 1'b0);
    read_expect(AddrStatus, StatusRestart);
    if (apply_request !== 1'b0) fail("RESTART with CANCEL kept the APPLY");
    pulse_restart_tagged();

    // With APPLY and CANCEL, a CANCEL and a RESTART
    write_expect(AddrCtrl, Restart | Apply | Cancel, 1'b0);
    read_expect(AddrStatus, StatusRestart);
    if (apply_request !== 1'b0) fail("RESTART with APPLY and CANCEL started an APPLY");
    pulse_restart_tagged();

    // With a refused CANCEL, PSLVERR for the CANCEL and the RESTART still acts
    write_expect(AddrCtrl, Apply, 1'b0);
    pulse_tagged();
    write_expect(AddrCtrl, Restart | Cancel, 1'b1);
    read_expect(AddrStatus, StatusRestart | StatusPendingTagged);
    // The apply and the restart finish in either order
    pulse_done();
    read_expect(AddrStatus, StatusRestart);
    pulse_restart_tagged();
    read_expect(AddrStatus, 32'h0);

    // RESTART while an APPLY is pending, and APPLY while a RESTART is pending
    write_expect(AddrCtrl, Apply, 1'b0);
    write_expect(AddrCtrl, Restart, 1'b0);
    read_expect(AddrStatus, StatusRestart | StatusPending);
    pulse_tagged();
    read_expect(AddrStatus, StatusRestart | StatusPendingTagged);
    pulse_restart_tagged();
    read_expect(AddrStatus, StatusPendingTagged);
    pulse_done();
    write_expect(AddrCtrl, Restart, 1'b0);
    write_expect(AddrCtrl, Apply, 1'b0);
    read_expect(AddrStatus, StatusRestart | StatusPending);
    // Both tagged by the same beat
    apply_tagged   = 1'b1;
    restart_tagged = 1'b1;
    @(posedge clk);
    #1;
    apply_tagged   = 1'b0;
    restart_tagged = 1'b0;
    read_expect(AddrStatus, StatusPendingTagged);
    pulse_done();
    read_expect(AddrStatus, 32'h0);

    // RESTART leaves the registers alone
    write_expect(AddrSignal, 32'h0000_1234, 1'b0);
    write_expect(AddrCtrl, Restart, 1'b0);
    read_expect(AddrSignal, 32'h0000_1234);
    write_expect(AddrSignal, 32'h0000_4321, 1'b0);
    read_expect(AddrSignal, 32'h0000_4321);
    pulse_restart_tagged();
    write_expect(AddrSignal, 32'd16, 1'b0);
    if (clear_pulses != clears) fail("RESTART pulsed CLEAR");
  endtask

  // One CLEAR pulse per CTRL write with CLEAR and PSTRB[0], and nothing else
  task automatic clear_rules();
    int pulses;
    pulses = clear_pulses;
    write_expect(AddrCtrl, Clear, 1'b0);
    if (clear_pulses != pulses + 1) fail("no single pulse on CLEAR");
    read_expect(AddrStatus, 32'h0);
    if (restart_request !== 1'b0 || apply_request !== 1'b0) fail("CLEAR made a request");
    write_expect(AddrCtrl, Clear, 1'b0, 4'b1110);
    write_expect(AddrCtrl, 32'hffff_ffff, 1'b0, 4'b1110);
    if (clear_pulses != pulses + 1) fail("CLEAR without PSTRB[0]");
    write_expect(AddrCtrl, Clear, 1'b0, 4'b0001);
    if (clear_pulses != pulses + 2) fail("CLEAR with PSTRB[0] alone");
    write_expect(AddrCtrl, CtrlReserved, 1'b0);
    write_expect(AddrCtrl, Apply | Cancel | Restart, 1'b0);
    pulse_restart_tagged();
    read_expect(AddrCtrl, 32'h0);
    if (clear_pulses != pulses + 2) fail("CLEAR pulse without the CLEAR bit");

    // With the other actions, each acts
    write_expect(AddrCtrl, Clear | Apply, 1'b0);
    if (clear_pulses != pulses + 3) fail("CLEAR with APPLY");
    read_expect(AddrStatus, StatusPending);
    write_expect(AddrCtrl, Clear | Cancel, 1'b0);
    read_expect(AddrStatus, 32'h0);
    write_expect(AddrCtrl, Clear | Restart, 1'b0);
    read_expect(AddrStatus, StatusRestart);
    pulse_restart_tagged();
    write_expect(AddrCtrl, Apply, 1'b0);
    pulse_tagged();
    write_expect(AddrCtrl, Clear | Cancel, 1'b1);
    if (clear_pulses != pulses + 6) fail("CLEAR with the other actions");
    pulse_done();

    // Back to back
    write_expect(AddrCtrl, Clear, 1'b0);
    write_expect(AddrCtrl, Clear, 1'b0);
    if (clear_pulses != pulses + 8) fail("back-to-back CLEAR");
    read_expect(AddrMspeWindow, ResetWindow);
    read_expect(AddrStatus, 32'h0);
  endtask

  // A reset in the middle ends a pending RESTART and returns the window to 8
  task automatic second_reset();
    write_expect(AddrMspeWindow, 32'h2, 1'b0);
    write_expect(AddrCtrl, Restart | Apply, 1'b0);
    if (restart_request !== 1'b1 || mspe_window !== 4'd2) fail("before the second reset");
    rst_n = 1'b0;
    #1;
    if (restart_request !== 1'b0 || apply_request !== 1'b0) fail("requests held through reset");
    if (mspe_window !== 4'd8) fail("window held through reset");
    if (monitor_clear !== 1'b0 || mspe_window_write !== 1'b0) fail("pulses in reset");
    repeat (2) @(posedge clk);
    #1;
    rst_n = 1'b1;
    @(posedge clk);
    #1;
    read_expect(AddrStatus, 32'h0);
    read_expect(AddrMspeWindow, ResetWindow);
  endtask

  initial begin
    #1 rst_n = 1'b0;
    reset_checks();
    reset_values();
    read_write();
    strobes();
    unmapped();
    apply_rules();
    if (restart_request !== 1'b0 || clear_pulses != 0 || window_pulses != 0)
      fail("RESTART, CLEAR or window touched by the APPLY tests");
    monitor_registers();
    window_register();
    restart_rules();
    clear_rules();
    second_reset();
    $display("tb_cpr_regs lanes %0d: %0d accesses, %0d errors", Lanes, accesses, errors);
    if (errors != 0) begin
      $fatal(1, "TEST FAILED tb_cpr_regs");
    end
    $display("TEST PASSED tb_cpr_regs");
    $finish;
  end

endmodule
