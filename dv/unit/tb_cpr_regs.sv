// Register file unit testbench: map, reset values, strobes, error responses and the APPLY rules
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

  // Writable bits and reset values of the interface document
  localparam logic [31:0] MaskMode = 32'h0000_0013;
  localparam logic [31:0] MaskEst = 32'h0000_0f1f;
  localparam logic [31:0] MaskDelta = 32'h003f_ffff;
  localparam logic [31:0] MaskFreq = 32'h0000_0171;
  localparam logic [31:0] MaskRing = 32'h0001_ffff;
  localparam logic [31:0] MaskQam = 32'h0000_7f07;
  localparam logic [31:0] MaskSignal = 32'h0000_ffff;
  localparam logic [31:0] MaskBeta = 32'h0003_ffff;
  localparam logic [31:0] MaskPilot = 32'h0000_000f;
  localparam logic [31:0] ResetEst = 32'h0000_0800;
  localparam logic [31:0] ResetRingInner = 32'd5400;
  localparam logic [31:0] ResetRingOuter = 32'd12600;
  localparam logic [31:0] ResetQam = 32'h0000_1e06;
  localparam logic [31:0] ResetSignal = 32'd16;

  localparam logic [31:0] Apply = 32'h1;
  localparam logic [31:0] Cancel = 32'h2;
  localparam logic [31:0] StatusPending = 32'h2;
  localparam logic [31:0] StatusPendingTagged = 32'h6;
  localparam logic [31:0] StatusSignal = 32'h8;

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
      .signal_i(signal)
  );

  always #5 clk = ~clk;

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
                         input bit tag_in_access = 0, input bit done_in_access = 0);
    req.psel = 1'b1;
    req.penable = 1'b0;
    req.pwrite = write;
    req.paddr = addr;
    req.pwdata = data;
    req.pstrb = write ? strb : 4'h0;
    req.pprot = 3'($urandom);
    @(posedge clk);
    #1;
    req.penable  = 1'b1;
    apply_tagged = tag_in_access;
    apply_done   = done_in_access;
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
    req.psel = 1'b0;
    req.penable = 1'b0;
    accesses++;
    #1;
    if (resp.pslverr !== 1'b0 || resp.prdata !== '0) fail("response outside the access phase");
  endtask

  task automatic write_expect(addr_t addr, logic [31:0] data, logic expected_error,
                              logic [3:0] strb = 4'hf, bit tag_in_access = 0);
    logic [31:0] rdata;
    logic slverr;
    access (1'b1, addr, data, strb, rdata, slverr, tag_in_access);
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
    if (resp.prdata !== 32'h4350_5201 || resp.pslverr !== 1'b0) fail("held access after reset");
    @(posedge clk);
    #1;
    req.psel = 1'b0;
    req.penable = 1'b0;
  endtask

  task automatic reset_values();
    read_expect(AddrId, 32'h4350_5201);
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
    read_expect(beta_addr(1), 32'h0003_ffff);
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
    read_expect(AddrId, 32'h4350_5201);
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
    write_expect(beta_addr(2), 32'h0002_0000, 1'b0, 4'b0100);
    read_expect(beta_addr(2), 32'h0002_2345);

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
        'h030,
        'h034,
        'h03c,
        'h040,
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
    read_expect(beta_addr(Lanes), 32'(1000 * Lanes + 7));
  endtask

  task automatic apply_rules();
    settings_t settings_before;
    coef_t [Lanes-1:0] beta_before;

    // CTRL writes without the APPLY bit start nothing
    write_expect(AddrCtrl, 32'h0, 1'b0);
    read_expect(AddrStatus, 32'h0);
    if (apply_request !== 1'b0) fail("CTRL = 0 started an APPLY");
    write_expect(AddrCtrl, 32'hffff_fffc, 1'b0);
    read_expect(AddrStatus, 32'h0);
    if (apply_request !== 1'b0) fail("unused CTRL bits started an APPLY");
    write_expect(AddrCtrl, 32'h0000_0100, 1'b0, 4'b0011);
    read_expect(AddrStatus, 32'h0);
    if (apply_request !== 1'b0) fail("CTRL bit 8 started an APPLY");
    write_expect(AddrCtrl, 32'hffff_fffe, 1'b0);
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
    write_expect(AddrCtrl, 32'hffff_fffc, 1'b0);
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
    // without PSTRB[0] the action bits do nothing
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

  initial begin
    #1 rst_n = 1'b0;
    reset_checks();
    reset_values();
    read_write();
    strobes();
    unmapped();
    apply_rules();
    $display("tb_cpr_regs lanes %0d: %0d accesses, %0d errors", Lanes, accesses, errors);
    if (errors != 0) begin
      $fatal(1, "TEST FAILED tb_cpr_regs");
    end
    $display("TEST PASSED tb_cpr_regs");
    $finish;
  end

endmodule
