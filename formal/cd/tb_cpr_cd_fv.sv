// Random run of the compensator's proof harnesses, so that their properties are also checked by simulation
module tb_cpr_cd_fv;

  import cpr_cd_pkg::*;

  localparam int unsigned Cycles = 100000;
  localparam int unsigned PhaseCycles = 2000;
  localparam int unsigned StreamResetEvery = 5000;
  localparam int unsigned BankResetEvery = 20000;

  localparam logic [ApbAddrWidth-1:0] CommandOffset = 'h004;
  localparam logic [ApbAddrWidth-1:0] ChirpOffset = 'h008;
  localparam logic [ApbAddrWidth-1:0] EdgeOffset = 'h00c;
  localparam logic [ApbAddrWidth-1:0] CoefIndexOffset = 'h020;
  localparam logic [ApbAddrWidth-1:0] CoefDataOffset = 'h024;
  localparam logic [ApbAddrWidth-1:0] StatusOffset = 'h030;
  localparam int unsigned Points = CPR_CD_CFG_LAYOUT.points;

  logic clk;
  logic stream_rst_n;
  logic bank_rst_n;

  // Stream skeleton
  logic in_valid;
  logic out_ready;
  logic apply_tag;
  logic pick_first;
  logic pick_second;
  logic in_ready;
  logic out_valid;

  // Bank harness on the layout top
  logic bank_in_valid;
  logic bank_out_ready;
  logic psel;
  logic penable;
  logic [ApbAddrWidth-1:0] paddr;
  logic pwrite;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic bank_in_ready;
  logic bank_out_valid;
  logic pready;

  // Top order harness on the layout top, with register reads only
  logic top_in_valid;
  logic top_out_ready;
  logic top_psel;
  logic top_penable;
  logic [ApbAddrWidth-1:0] top_paddr;
  logic top_pick_first;
  logic top_pick_second;
  logic top_in_ready;
  logic top_out_valid;
  logic top_pready;

  int unsigned in_percent;
  int unsigned ready_percent;
  bit wait_for_valid;
  int unsigned delivered = 0;
  int unsigned watched = 0;
  int unsigned stalls = 0;
  int unsigned bank_delivered = 0;
  int unsigned applies = 0;
  int unsigned stalled_applies = 0;
  int unsigned loads = 0;
  int unsigned changed_loads = 0;
  int unsigned generates = 0;
  int unsigned refusals = 0;
  int unsigned top_delivered = 0;
  int unsigned top_watched = 0;

  cpr_cd_order_fv u_stream (
      .clk_i(clk),
      .rst_ni(stream_rst_n),
      .in_valid_i(in_valid),
      .out_ready_i(out_ready),
      .apply_tag_i(apply_tag),
      .pick_first_i(pick_first),
      .pick_second_i(pick_second),
      .in_ready_o(in_ready),
      .out_valid_o(out_valid)
  );

  cpr_cd_bank_fv u_bank (
      .clk_i(clk),
      .rst_ni(bank_rst_n),
      .in_valid_i(bank_in_valid),
      .out_ready_i(bank_out_ready),
      .psel_i(psel),
      .penable_i(penable),
      .paddr_i(paddr),
      .pwrite_i(pwrite),
      .pwdata_i(pwdata),
      .pstrb_i(pstrb),
      .in_ready_o(bank_in_ready),
      .out_valid_o(bank_out_valid),
      .pready_o(pready)
  );

  cpr_cd_top_order_fv u_top_order (
      .clk_i(clk),
      .rst_ni(stream_rst_n),
      .in_valid_i(top_in_valid),
      .out_ready_i(top_out_ready),
      .psel_i(top_psel),
      .penable_i(top_penable),
      .paddr_i(top_paddr),
      .pwrite_i(1'b0),
      .pwdata_i('0),
      .pstrb_i('0),
      .pick_first_i(top_pick_first),
      .pick_second_i(top_pick_second),
      .in_ready_o(top_in_ready),
      .out_valid_o(top_out_valid),
      .pready_o(top_pready)
  );

  // The clock starts after reset is asserted, so that every flop sees the edge of the resets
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
    if (stream_rst_n) begin
      delivered <= delivered + 32'(out_valid && out_ready);
      watched   <= watched + 32'(u_stream.deliver && u_stream.shown_marks[1]);
      stalls    <= stalls + 32'(u_stream.live_q && !in_ready);
    end
    if (bank_rst_n) begin
      bank_delivered <= bank_delivered + 32'(bank_out_valid && bank_out_ready);
      applies <= applies + 32'(u_bank.apply_taken);
      stalled_applies <= stalled_applies + 32'(u_bank.apply_taken && !bank_in_ready);
      loads <= loads + 32'(u_bank.load);
      changed_loads <= changed_loads + 32'(u_bank.past_load_q && u_bank.active != u_bank.past_active_q);
      generates <= generates + 32'(u_bank.generate_taken);
      refusals <= refusals + 32'(u_bank.apply_asked && pready && u_bank.apb_resp.pslverr);
    end
    if (stream_rst_n) begin
      top_delivered <= top_delivered + 32'(top_out_valid && top_out_ready);
      top_watched <= top_watched + 32'(u_top_order.second_shown && top_out_ready);
    end
  end

  // APB4 master of the bank harness: a setup cycle, then the access held until PREADY
  logic apb_done = 1'b0;

  always @(posedge clk) begin
    apb_done <= psel && penable && pready;
  end

  task automatic draw_access();
    int unsigned pick;
    pick = $urandom % 100;
    pwrite = 1'b1;
    pstrb = chance(90) ? 4'hf : 4'($urandom);
    pwdata = $urandom;
    if (pick < 35) begin
      // APPLY mostly, sometimes GENERATE, CLEAR or two at once
      paddr = CommandOffset;
      pwdata[2:0] = chance(75) ? 3'b001 : chance(40) ? 3'b010 : 3'($urandom);
    end else if (pick < 60) begin
      paddr = CoefDataOffset;
      pwrite = chance(80);
      pwdata[15:0] = 16'($signed($urandom_range(0, 2100)) - 1050);
      pwdata[31:16] = 16'($signed($urandom_range(0, 2100)) - 1050);
    end else if (pick < 70) begin
      paddr = CoefIndexOffset;
      pwdata = '0;
      pwdata[7:0] = chance(90) ? 8'($urandom % Points) : 8'($urandom);
      pwdata[16] = chance(15);
    end else if (pick < 85) begin
      paddr = StatusOffset;
      pwrite = 1'b0;
    end else if (pick < 90) begin
      paddr = chance(50) ? ChirpOffset : EdgeOffset;
    end else begin
      paddr = ApbAddrWidth'($urandom);
      pwrite = chance(50);
    end
    if (!pwrite) begin
      pstrb = '0;
    end
  endtask

  always @(negedge clk) begin
    if (apb_done) begin
      psel <= 1'b0;
      penable <= 1'b0;
    end else if (psel && !penable) begin
      penable <= 1'b1;
    end else if (!psel && chance(30)) begin
      draw_access();
      psel <= 1'b1;
    end
  end

  // Read-only APB4 master of the top order harness
  logic top_apb_done = 1'b0;

  always @(posedge clk) begin
    top_apb_done <= top_psel && top_penable && top_pready;
  end

  always @(negedge clk) begin
    if (top_apb_done) begin
      top_psel <= 1'b0;
      top_penable <= 1'b0;
    end else if (top_psel && !top_penable) begin
      top_penable <= 1'b1;
    end else if (!top_psel && chance(20)) begin
      top_psel  <= 1'b1;
      top_paddr <= ApbAddrWidth'($urandom);
    end
  end

  initial begin
    top_psel = 1'b0;
    top_penable = 1'b0;
    top_paddr = '0;
    top_in_valid = 1'b0;
    top_out_ready = 1'b0;
    top_pick_first = 1'b0;
    top_pick_second = 1'b0;
    stream_rst_n = 1'b1;
    bank_rst_n = 1'b1;
    in_valid = 1'b0;
    out_ready = 1'b0;
    apply_tag = 1'b0;
    pick_first = 1'b0;
    pick_second = 1'b0;
    bank_in_valid = 1'b0;
    bank_out_ready = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    paddr = '0;
    pwrite = 1'b0;
    pwdata = '0;
    pstrb = '0;
    in_percent = 90;
    ready_percent = 90;
    wait_for_valid = 1'b0;
    #1 stream_rst_n = 1'b0;
    bank_rst_n = 1'b0;

    repeat (3) @(negedge clk);
    stream_rst_n = 1'b1;
    bank_rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      if (cycle % PhaseCycles == 0) begin
        in_percent = $urandom_range(0, 100);
        ready_percent = $urandom_range(5, 100);
        wait_for_valid = chance(30);
      end

      // Resets in mid-traffic, the bank harness's less often, so that it sees long runs of accesses
      stream_rst_n = !(cycle % StreamResetEvery == StreamResetEvery - 1);
      bank_rst_n = !(cycle % BankResetEvery == BankResetEvery - 1);

      in_valid = chance(in_percent);
      out_ready = chance(ready_percent) && (!wait_for_valid || out_valid);
      apply_tag = chance(10);
      pick_first = chance(2);
      pick_second = chance(5);

      top_in_valid = chance(in_percent);
      top_out_ready = chance(ready_percent) && (!wait_for_valid || top_out_valid);
      top_pick_first = chance(2);
      top_pick_second = chance(5);

      bank_in_valid = chance(in_percent);
      bank_out_ready = chance(ready_percent) && (!wait_for_valid || bank_out_valid);

      @(negedge clk);
    end

    $display("skeleton: delivered %0d, watched beats delivered %0d, stalled cycles %0d", delivered,
             watched, stalls);
    $display("bank: delivered %0d, APPLY %0d (%0d in a stall), loads %0d (%0d changing a checked bin)",
             bank_delivered, applies, stalled_applies, loads, changed_loads);
    $display("bank: GENERATE %0d, APPLY refused %0d", generates, refusals);
    $display("top: delivered %0d, watched beats delivered %0d", top_delivered, top_watched);
    if (delivered > Cycles / 10 && watched > Cycles / StreamResetEvery / 2 && stalls > Cycles / 100 &&
        bank_delivered > Cycles / 10 && applies > 500 && stalled_applies > 20 && loads > 500 &&
        changed_loads > 50 && generates > 20 && refusals > 100 && top_delivered > Cycles / 10 &&
        top_watched > Cycles / StreamResetEvery / 2) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: too little traffic to check the properties");
    end
    $finish;
  end

endmodule
