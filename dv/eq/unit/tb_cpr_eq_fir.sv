// Unit testbench of cpr_eq_fir against vectors from fir_vectors.py
module tb_cpr_eq_fir;

  import cpr_eq_pkg::*;

`ifdef CPR_EQ_TB_LAYOUT
  localparam cpr_eq_cfg_t Cfg = CPR_EQ_CFG_LAYOUT;
`else
  localparam cpr_eq_cfg_t Cfg = CPR_EQ_CFG_DEFAULT;
`endif
  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned Taps = Cfg.taps;
  localparam int unsigned WindowSamples = 2 * Lanes + Taps - 2;
  localparam int unsigned Stages = LatencyFir;
  localparam int unsigned MaxItems = 4096;
  localparam int unsigned TimeoutCycles = 100000;
  localparam int unsigned PhaseCycles = 60;

  typedef cplx_tap_t [Filters-1:0][Taps-1:0] tap_set_t;
  typedef cplx8_t [WindowSamples-1:0] window_t;
  typedef cplx_full_t [Lanes-1:0] outputs_t;

  typedef struct packed {
    tap_set_t taps;
    window_t  y;
    window_t  x;
  } item_t;

  typedef struct packed {
    outputs_t y;
    outputs_t x;
  } result_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic advance = 1'b0;

  info_t info_in;
  window_t x_in;
  window_t y_in;
  tap_set_t taps_in;
  info_t info_out;
  outputs_t x_out;
  outputs_t y_out;

  item_t stimulus[MaxItems];
  result_t expected[MaxItems];
  int unsigned item_count;

  always #1.389 clk = ~clk;

  cpr_eq_fir #(
      .CFG(Cfg)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .advance_i(advance),
      .info_i(info_in),
      .x_i(x_in),
      .y_i(y_in),
      .taps_i(taps_in),
      .info_o(info_out),
      .x_o(x_out),
      .y_o(y_out)
  );

  // Vector files
  task automatic load(input string directory);
    int fd;
    int fields;
    int unsigned expected_count;
    tap_set_t taps;
    window_t y;
    window_t x;
    outputs_t out_y;
    outputs_t out_x;

    fd = $fopen({directory, "/stimulus.hex"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/stimulus.hex", directory);
    item_count = 0;
    while (!$feof(
        fd
    )) begin
      fields = $fscanf(fd, "%h %h %h\n", taps, y, x);
      if (fields == 3) begin
        if (item_count == MaxItems) $fatal(1, "too many stimulus lines");
        stimulus[item_count++] = '{taps: taps, y: y, x: x};
      end else if (fields > 0 || !$feof(fd)) begin
        $fatal(1, "unparsed stimulus line %0d", item_count + 1);
      end
    end
    $fclose(fd);

    fd = $fopen({directory, "/expected.hex"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/expected.hex", directory);
    expected_count = 0;
    while (!$feof(
        fd
    )) begin
      fields = $fscanf(fd, "%h %h\n", out_y, out_x);
      if (fields == 2) begin
        if (expected_count == MaxItems) $fatal(1, "too many expected lines");
        expected[expected_count++] = '{y: out_y, x: out_x};
      end else if (fields > 0 || !$feof(fd)) begin
        $fatal(1, "unparsed expected line %0d", expected_count + 1);
      end
    end
    $fclose(fd);

    if (item_count == 0) $fatal(1, "empty vector files");
    if (expected_count != item_count) begin
      $fatal(1, "%0d stimulus lines but %0d expected", item_count, expected_count);
    end
  endtask

  function automatic item_t noise();
    item_t item;
    for (int unsigned b = 0; b < $bits(item_t); b += 32) begin
      item[b+:32] = $urandom();
    end
    return item;
  endfunction

  // Reference timing: item index and sideband per stage, -1 for a bubble
  int pipe[Stages];
  info_t pipe_info[Stages];
  int offered = -1;
  info_t offered_info = '0;
  int next_item = 0;
  int unsigned checked = 0;
  int unsigned errors = 0;
  int unsigned stalls = 0;
  int unsigned bubbles = 0;
  logic running = 1'b0;

  task automatic report(input string message);
    errors++;
    if (errors <= 20) $display("%0t: %s", $time, message);
  endtask

  task automatic compare(input int index);
    result_t want;
    want = expected[index];
    if (x_out === want.x && y_out === want.y) return;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      if (x_out[lane] !== want.x[lane]) begin
        report($sformatf(
               "item %0d lane %0d: Y_X (%0d, %0d), expected (%0d, %0d)",
               index,
               lane,
               x_out[lane].re,
               x_out[lane].im,
               want.x[lane].re,
               want.x[lane].im
               ));
      end
      if (y_out[lane] !== want.y[lane]) begin
        report($sformatf(
               "item %0d lane %0d: Y_Y (%0d, %0d), expected (%0d, %0d)",
               index,
               lane,
               y_out[lane].re,
               y_out[lane].im,
               want.y[lane].re,
               want.y[lane].im
               ));
      end
    end
  endtask

  function automatic void clear_pipe();
    for (int s = 0; s < Stages; s++) begin
      pipe[s] = -1;
      pipe_info[s] = '0;
    end
  endfunction

  function automatic logic busy();
    for (int s = 0; s < Stages; s++) begin
      if (pipe[s] >= 0) return 1'b1;
    end
    return offered >= 0;
  endfunction

  // Check the cycle that ends at this edge, then step the reference
  always @(posedge clk) begin
    if (!rst_n) begin
      if (info_out !== '0) report($sformatf("sideband %b in reset", info_out));
    end else if (running) begin
      if (info_out !== pipe_info[Stages-1]) begin
        report($sformatf("sideband %b, expected %b", info_out, pipe_info[Stages-1]));
      end
      if (pipe[Stages-1] >= 0) begin
        compare(pipe[Stages-1]);
        checked += int'(advance);
      end
      if (advance) begin
        for (int s = Stages - 1; s > 0; s--) begin
          pipe[s] = pipe[s-1];
          pipe_info[s] = pipe_info[s-1];
        end
        pipe[0] = offered;
        pipe_info[0] = offered_info;
      end else begin
        stalls++;
      end
    end
  end

  initial begin
    string directory;
    int unsigned seed;
    int unsigned cycles;
    int unsigned bubble_percent;
    int unsigned advance_percent;
    int unsigned reset_cycle;
    int unsigned lost;

    if (!$value$plusargs("vectors=%s", directory)) $fatal(1, "+vectors=DIR is required");
    // The simulator's seed draws the run, and +seed=N overrides it
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    load(directory);
    clear_pipe();

    // Reset after time 0, because a simulator can miss a falling edge at time 0
    info_in = '0;
    {taps_in, y_in, x_in} = noise();
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    running = 1'b1;

    // One reset in the middle of the run loses the items in flight
    reset_cycle = item_count / 4 + $urandom_range(item_count / 4);
    cycles = 0;
    bubble_percent = 0;
    advance_percent = 100;
    lost = 0;
    while (next_item < int'(item_count) || busy()) begin
      @(negedge clk);
      cycles++;
      if (cycles > TimeoutCycles) begin
        $display("timeout with %0d of %0d items checked", checked, item_count);
        $display("TEST FAILED");
        $fatal(1, "timeout");
      end

      if (cycles == reset_cycle) begin
        // An offered item that the last edge took is already in the pipe
        for (int s = 0; s < Stages; s++) lost += int'(pipe[s] >= 0);
        lost += int'(offered >= 0 && !advance);
        rst_n   = 1'b0;
        running = 1'b0;
        advance = 1'b0;
        clear_pipe();
        offered = -1;
        offered_info = '0;
        info_in = '0;
        repeat (2) @(negedge clk);
        rst_n   = 1'b1;
        running = 1'b1;
        continue;
      end

      // New traffic pattern per phase
      if (cycles % PhaseCycles == 0) begin
        bubble_percent  = $urandom_range(3) * 20;
        advance_percent = ($urandom_range(2) == 0) ? 100 : 40 + $urandom_range(5) * 10;
      end

      // Inputs are taken at an advance, and held while stalled
      if (advance || offered < 0) begin
        if (next_item < int'(item_count) && $urandom_range(99) >= bubble_percent) begin
          offered = next_item++;
          offered_info = '{valid: 1'b1, first: 1'($urandom()), last: 1'($urandom())};
          {taps_in, y_in, x_in} = stimulus[offered];
        end else begin
          // Bubbles carry noise and random tags with valid low
          offered = -1;
          offered_info = '{valid: 1'b0, first: 1'($urandom()), last: 1'($urandom())};
          {taps_in, y_in, x_in} = noise();
          bubbles++;
        end
        info_in = offered_info;
      end
      advance = ($urandom_range(99) < advance_percent);
    end

    repeat (4) @(negedge clk);
    $display("%0d of %0d items checked, %0d lost at the reset, %0d stalls, %0d bubbles, %0d errors",
             checked, item_count, lost, stalls, bubbles, errors);
    if (checked + lost != item_count) report("items went missing");
    if (errors == 0 && checked > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("%0d errors", errors);
    end
    $finish;
  end

endmodule
