// Random run of the equalizer's proof harnesses, so that their properties are also checked by simulation
module tb_cpr_eq_fv;

  import cpr_eq_pkg::*;

  localparam int unsigned StreamLanes = 2;
  localparam int unsigned StreamTaps = 3;
  localparam int unsigned BankTaps = 3;
  localparam int unsigned BankIndexWidth = $clog2(Filters * BankTaps);
  localparam int unsigned TopCountWidth = 8;
  localparam int unsigned Cycles = 200000;
  localparam int unsigned PhaseCycles = 2000;
  localparam int unsigned ResetEvery = 50000;
  localparam int unsigned TopEpoch = 4000;
  localparam logic [ApbAddrWidth-1:0] CtrlOffset = 'h004;
  // Freeze with the X-Y alignment left on
  localparam logic [31:0] CtrlFrozen = 32'h18;

  logic clk;
  logic rst_n;
  logic top_rst_n;

  // Stream skeleton
  logic in_valid;
  logic out_ready;
  logic auto_restart;
  logic pick_first;
  logic pick_second;
  logic in_ready;
  logic out_valid;

  // Tap bank
  logic bank_advance;
  logic bank_valid;
  settings_t bank_settings;
  logic result_valid;
  window_result_t result;
  cplx_grad_t [Filters-1:0][BankTaps-1:0] grad;
  logic tap_reset;
  logic [BankIndexWidth-1:0] tap_index;
  logic tap_write_re;
  logic tap_write_im;
  acc_t tap_wdata;

  // Top
  logic top_in_valid;
  logic top_out_ready;
  logic psel;
  logic penable;
  logic [ApbAddrWidth-1:0] paddr;
  logic pwrite;
  logic [31:0] pwdata;
  logic top_pick;
  logic top_pick_second;
  logic top_in_ready;
  logic top_out_valid;
  logic pready;
  logic frozen;

  int unsigned in_percent;
  int unsigned ready_percent;
  bit wait_for_valid;
  int unsigned delivered = 0;
  int unsigned loads = 0;
  int unsigned changes = 0;
  int unsigned top_delivered = 0;
  int unsigned watched = 0;
  int unsigned top_watched = 0;
  int unsigned spike_checks = 0;
  int unsigned errors = 0;

  cpr_eq_order_fv #(
      .Lanes(StreamLanes),
      .Taps (StreamTaps)
  ) u_stream (
      .clk_i(clk),
      .rst_ni(top_rst_n),
      .in_valid_i(in_valid),
      .out_ready_i(out_ready),
      .auto_restart_i(auto_restart),
      .pick_first_i(pick_first),
      .pick_second_i(pick_second),
      .in_ready_o(in_ready),
      .out_valid_o(out_valid)
  );

  cpr_eq_taps_fv #(
      .Taps(BankTaps)
  ) u_bank (
      .clk_i(clk),
      .rst_ni(rst_n),
      .advance_i(bank_advance),
      .in_valid_i(bank_valid),
      .settings_i(bank_settings),
      .result_valid_i(result_valid),
      .result_i(result),
      .grad_i(grad),
      .tap_reset_i(tap_reset),
      .tap_index_i(tap_index),
      .tap_write_re_i(tap_write_re),
      .tap_write_im_i(tap_write_im),
      .tap_wdata_i(tap_wdata)
  );

  cpr_eq_top_order_fv #(
      .CountWidth(TopCountWidth)
  ) u_top_order (
      .clk_i(clk),
      .rst_ni(top_rst_n),
      .in_valid_i(top_in_valid && frozen),
      .out_ready_i(top_out_ready),
      .psel_i(psel),
      .penable_i(penable),
      .paddr_i(paddr),
      .pwrite_i(pwrite),
      .pwdata_i(pwdata),
      .pstrb_i(4'hf),
      .pick_first_i(top_pick),
      .pick_second_i(top_pick_second),
      .in_ready_o(top_in_ready),
      .out_valid_o(top_out_valid),
      .pready_o(pready)
  );

  // The clock starts after reset is asserted, so that every flop sees the edge of rst_n
  initial begin
    clk = 1'b0;
    #4;
    forever #1 clk = ~clk;
  end

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // Traffic seen
  always @(posedge clk) begin
    if (top_rst_n) begin
      delivered <= delivered + 32'(out_valid && out_ready);
      watched   <= watched + 32'(u_stream.second_shown && out_ready);
    end
    if (rst_n) begin
      loads   <= loads + 32'(u_bank.load);
      changes <= changes + 32'(u_bank.adapt_change && u_bank.live_q);
    end
    if (top_rst_n) begin
      top_delivered <= top_delivered + 32'(top_out_valid && top_out_ready);
      top_watched   <= top_watched + 32'(u_top_order.second_shown && top_out_ready);
    end
  end

  // Stand-in of the bounded proof for the FIR's tap copies. The copies must hold the spike whenever a beat
  // is in the first FIR stage and the taps are frozen.
  always @(posedge clk) begin
    if (top_rst_n && frozen && u_top_order.u_top.u_top.u_fir.info_q[0].valid) begin
      spike_checks <= spike_checks + 1;
      if (u_top_order.u_top.u_top.u_fir.tap_q != u_top_order.fir_spike_taps) begin
        errors <= errors + 1;
        $error("FIR tap copies differ from the centre spike of the bounded proof");
      end
    end
  end

  // APB master of the top, which freezes the taps after each reset and then only reads. Accesses are held
  // until PREADY, as APB4 requires.
  logic apb_done = 1'b0;

  always @(posedge clk) begin
    apb_done <= psel && penable && pready;
  end

  always @(negedge clk) begin
    if (!top_rst_n) begin
      frozen <= 1'b0;
      psel <= 1'b1;
      penable <= 1'b0;
      paddr <= CtrlOffset;
      pwrite <= 1'b1;
      pwdata <= CtrlFrozen;
    end else if (apb_done) begin
      frozen <= 1'b1;
      psel <= 1'b0;
      penable <= 1'b0;
      pwrite <= 1'b0;
    end else if (psel && !penable) begin
      penable <= 1'b1;
    end else if (!psel && frozen && chance(20)) begin
      psel   <= 1'b1;
      paddr  <= ApbAddrWidth'($urandom);
      pwrite <= 1'b0;
    end
  end

  // Tap bank inputs as the correlator and the registers drive them, with one result a window, 45 to 47
  // advancing cycles after its last beat as in the pipeline, and tap writes only outside a pending span. The
  // result carries its window's freeze and length, because the step's shift adds log2 G and is only wide
  // enough for the lengths that the ingress gives.
  localparam int unsigned ResultDelay = LatencyIngress + LatencyFir + LatencyError + LatencyGrad;

  logic result_owed = 1'b0;
  logic owed_freeze = 1'b0;
  logic [3:0] owed_window_log = 4'(WindowLogMin);
  int unsigned result_delay = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_owed <= 1'b0;
    end else if (u_bank.accept_last) begin
      result_owed     <= 1'b1;
      owed_freeze     <= u_bank.window.settings.freeze;
      owed_window_log <= u_bank.window.window_log;
      result_delay    <= ResultDelay + $urandom % 3;
    end else if (result_owed && bank_advance) begin
      if (result_delay == 1) begin
        result_owed <= 1'b0;
      end
      result_delay <= result_delay - 1;
    end
  end

  task automatic draw_bank();
    settings_t s;
    window_result_t r;
    for (int unsigned b = 0; b < $bits(settings_t); b += 32) begin
      s[b+:32] = $urandom();
    end
    for (int unsigned b = 0; b < $bits(window_result_t); b += 32) begin
      r[b+:32] = $urandom();
    end
    s.glog = chance(90) ? 3'd0 : 3'($urandom);
    s.freeze = chance(20);
    bank_settings = s;
    result_valid = result_owed && result_delay == 1 && bank_advance;
    r.window.settings.freeze = owed_freeze;
    r.window.window_log = owed_window_log;
    result = r;
    for (int f = 0; f < Filters; f++) begin
      for (int k = 0; k < BankTaps; k++) begin
        grad[f][k] = {$urandom(), $urandom()};
      end
    end
    tap_reset = chance(1);
    tap_index = BankIndexWidth'($urandom % (Filters * BankTaps));
    tap_write_re = chance(2) && !u_bank.pending;
    tap_write_im = !tap_write_re && chance(2) && !u_bank.pending;
    tap_wdata = acc_t'($urandom);
    bank_valid = chance(90);
  endtask

  initial begin
    rst_n = 1'b1;
    top_rst_n = 1'b1;
    in_valid = 1'b0;
    out_ready = 1'b0;
    auto_restart = 1'b0;
    pick_first = 1'b0;
    pick_second = 1'b0;
    bank_advance = 1'b0;
    draw_bank();
    top_in_valid = 1'b0;
    top_out_ready = 1'b0;
    top_pick = 1'b0;
    top_pick_second = 1'b0;
    in_percent = 90;
    ready_percent = 90;
    wait_for_valid = 1'b0;
    #1 rst_n = 1'b0;
    top_rst_n = 1'b0;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    top_rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      if (cycle % PhaseCycles == 0) begin
        in_percent = $urandom_range(10, 100);
        ready_percent = $urandom_range(5, 100);
        wait_for_valid = chance(30);
      end

      // Reset in mid-traffic. The tap bank's reset comes less often, so that it sees long runs of windows.
      rst_n = !(cycle % ResetEvery == ResetEvery - 1);
      top_rst_n = !(cycle % TopEpoch == TopEpoch - 1);

      in_valid = chance(in_percent);
      out_ready = chance(ready_percent) && (!wait_for_valid || out_valid);
      auto_restart = chance(3);
      pick_first = chance(2);
      pick_second = chance(5);
      top_pick = chance(2);
      top_pick_second = chance(5);

      bank_advance = rst_n && chance(85);
      draw_bank();

      top_in_valid  = chance(in_percent);
      top_out_ready = chance(ready_percent) && (!wait_for_valid || top_out_valid);

      @(negedge clk);
    end

    $display("skeleton: delivered %0d, watched beats delivered %0d", delivered, watched);
    $display("tap bank: loads %0d, adaptation changes %0d", loads, changes);
    $display("top: delivered %0d, watched beats delivered %0d, tap copy checks %0d", top_delivered,
             top_watched, spike_checks);
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
    end else if (delivered > Cycles / 10 && watched > Cycles / TopEpoch / 2 && loads > 100 &&
                 changes > 50 && top_delivered > Cycles / 10 &&
                 top_watched > Cycles / TopEpoch / 2 && spike_checks > Cycles / 10) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: too little traffic to check the properties");
    end
    $finish;
  end

endmodule
