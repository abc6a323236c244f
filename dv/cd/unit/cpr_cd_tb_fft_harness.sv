// One cpr_cd_fft configuration with its driver and checker, for tb_cpr_cd_fft
module cpr_cd_tb_fft_harness #(
    parameter int unsigned Points = 128,
    parameter int unsigned Kept = Points,
    parameter bit Inverse = 1'b0,
    parameter int unsigned Latency = 6,
    parameter string Name = "fft128_forward"
) (
    input  logic        clk_i,
    output logic        done_o,
    output int unsigned errors_o,
    output int unsigned checked_o
);

  import cpr_cd_pkg::*;

  localparam int unsigned InWidth = fft_width(Points, Inverse, 0);
  localparam int unsigned OutWidth = fft_out_width(Points, Inverse);
  localparam int unsigned InDigits = (2 * InWidth * Points + 3) / 4;
  localparam int unsigned OutDigits = (2 * OutWidth * Kept + 3) / 4;
  localparam int unsigned MaxItems = 1024;
  localparam int unsigned TimeoutCycles = 50000;
  localparam int unsigned PhaseCycles = 40;

  typedef logic [Points-1:0][2*InWidth-1:0] block_t;
  typedef logic [Kept-1:0][2*OutWidth-1:0] result_t;

  logic rst_n = 1'b1;
  logic advance = 1'b0;
  info_t info_in;
  block_t data_in;
  info_t info_out;
  result_t data_out;

  block_t stimulus[MaxItems];
  result_t expected[MaxItems];
  int unsigned item_count;

  cpr_cd_fft #(
      .Points (Points),
      .Kept   (Kept),
      .Inverse(Inverse)
  ) dut (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .advance_i(advance),
      .info_i(info_in),
      .data_i(data_in),
      .info_o(info_out),
      .data_o(data_out)
  );

  // Vector files, one hex word a line with as many digits as the port
  function automatic bit hex_line(string line, int unsigned digits);
    if (line.len() != int'(digits)) return 1'b0;
    for (int i = 0; i < line.len(); i++) begin
      byte character = line[i];
      if (!((character >= "0" && character <= "9") || (character >= "a" && character <= "f") ||
            (character >= "A" && character <= "F"))) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Line end, carriage return and spaces
  function automatic string strip(string line);
    int last = line.len() - 1;
    while (last >= 0 && (line[last] == 8'd10 || line[last] == 8'd13 || line[last] == 8'd32)) last--;
    return (last < 0) ? "" : line.substr(0, last);
  endfunction

  task automatic load(input string directory);
    int fd;
    int unsigned line_number;
    int unsigned expected_count;
    string line;
    string path;

    path = {directory, "/", Name, "_stimulus.hex"};
    fd   = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    item_count  = 0;
    line_number = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      line_number++;
      line = strip(line);
      if (line.len() == 0) continue;
      if (!hex_line(line, InDigits))
        $fatal(1, "%s line %0d: not %0d hex digits", path, line_number, InDigits);
      if (item_count == MaxItems) $fatal(1, "%s: more than %0d lines", path, MaxItems);
      if ($sscanf(line, "%h", stimulus[item_count]) != 1)
        $fatal(1, "%s line %0d unparsed", path, line_number);
      item_count++;
    end
    $fclose(fd);

    path = {directory, "/", Name, "_expected.hex"};
    fd   = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    expected_count = 0;
    line_number = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      line_number++;
      line = strip(line);
      if (line.len() == 0) continue;
      if (!hex_line(line, OutDigits))
        $fatal(1, "%s line %0d: not %0d hex digits", path, line_number, OutDigits);
      if (expected_count == MaxItems) $fatal(1, "%s: more than %0d lines", path, MaxItems);
      if ($sscanf(line, "%h", expected[expected_count]) != 1) begin
        $fatal(1, "%s line %0d unparsed", path, line_number);
      end
      expected_count++;
    end
    $fclose(fd);

    if (item_count == 0) $fatal(1, "%s: no vectors", Name);
    if (expected_count != item_count) begin
      $fatal(1, "%s: %0d stimulus lines but %0d expected", Name, item_count, expected_count);
    end
  endtask

  function automatic block_t noise();
    block_t block;
    for (int unsigned b = 0; b < $bits(block_t); b += 32) block[b+:32] = $urandom();
    return block;
  endfunction

  // Reference timing: item index and sideband per stage, -1 for a bubble
  int pipe[Latency];
  info_t pipe_info[Latency];
  int offered = -1;
  info_t offered_info = '0;
  int next_item = 0;
  int unsigned checked = 0;
  int unsigned errors = 0;
  int unsigned stalls = 0;
  int unsigned bubbles = 0;
  logic running = 1'b0;

  assign errors_o  = errors;
  assign checked_o = checked;

  task automatic report(input string message);
    errors++;
    if (errors <= 20) $display("%0t %s: %s", $time, Name, message);
  endtask

  function automatic int signed part(logic [2*OutWidth-1:0] element, bit imaginary);
    logic signed [OutWidth-1:0] value;
    value = imaginary ? element[OutWidth-1:0] : element[2*OutWidth-1:OutWidth];
    return int'(value);
  endfunction

  task automatic compare(input int index);
    if (data_out === expected[index]) return;
    for (int unsigned j = 0; j < Kept; j++) begin
      if (data_out[j] !== expected[index][j]) begin
        report($sformatf(
               "item %0d bin %0d: (%0d, %0d), expected (%0d, %0d)",
               index,
               Points - Kept + j,
               part(
                   data_out[j], 1'b0
               ),
               part(
                   data_out[j], 1'b1
               ),
               part(
                   expected[index][j], 1'b0
               ),
               part(
                   expected[index][j], 1'b1
               )
               ));
      end
    end
  endtask

  function automatic void clear_pipe();
    for (int s = 0; s < int'(Latency); s++) begin
      pipe[s] = -1;
      pipe_info[s] = '0;
    end
  endfunction

  function automatic logic busy();
    for (int s = 0; s < int'(Latency); s++) begin
      if (pipe[s] >= 0) return 1'b1;
    end
    return offered >= 0;
  endfunction

  // Check the cycle that ends at this edge, then step the reference
  always @(posedge clk_i) begin
    if (!rst_n) begin
      if (info_out !== '0) report($sformatf("sideband %b in reset", info_out));
    end else if (running) begin
      if (info_out !== pipe_info[Latency-1]) begin
        report($sformatf("sideband %b, expected %b", info_out, pipe_info[Latency-1]));
      end
      if (pipe[Latency-1] >= 0) begin
        compare(pipe[Latency-1]);
        checked += int'(advance);
      end
      if (advance) begin
        for (int s = Latency - 1; s > 0; s--) begin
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

    done_o = 1'b0;
    if (fft_latency(Points) != Latency) begin
      $fatal(1, "%s: fft_latency gives %0d cycles, expected %0d", Name, fft_latency(Points),
             Latency);
    end
    if (!$value$plusargs("vectors=%s", directory)) $fatal(1, "+vectors=DIR is required");
    // The simulator's seed draws the run, and +seed=N overrides it
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed + Kept + 1000 * int'(Inverse)));
    load(directory);
    clear_pipe();

    // Reset at the first falling clock edge, away from time 0, where a simulator can miss a falling edge, and
    // away from a rising edge, where the checks would race the asynchronous reset. The clock starts high to
    // keep a rising edge from sampling the state before reset.
    info_in = '0;
    data_in = noise();
    @(negedge clk_i);
    rst_n = 1'b0;
    repeat (3) @(negedge clk_i);
    rst_n = 1'b1;
    running = 1'b1;

    // One reset in the middle of the run loses the items in flight
    reset_cycle = item_count / 4 + $urandom_range(item_count / 4);
    cycles = 0;
    bubble_percent = 0;
    advance_percent = 100;
    lost = 0;
    while (next_item < int'(item_count) || busy()) begin
      @(negedge clk_i);
      cycles++;
      if (cycles > TimeoutCycles) begin
        report($sformatf("timeout with %0d of %0d items checked", checked, item_count));
        break;
      end

      if (cycles == reset_cycle) begin
        // An offered item that the last edge took is already in the pipe
        for (int s = 0; s < int'(Latency); s++) lost += int'(pipe[s] >= 0);
        lost += int'(offered >= 0 && !advance);
        rst_n   = 1'b0;
        running = 1'b0;
        advance = 1'b0;
        clear_pipe();
        offered = -1;
        offered_info = '0;
        info_in = '0;
        repeat (2) @(negedge clk_i);
        rst_n   = 1'b1;
        running = 1'b1;
        continue;
      end

      // New traffic pattern per phase
      if (cycles % PhaseCycles == 0) begin
        bubble_percent  = $urandom_range(3) * 20;
        advance_percent = ($urandom_range(2) == 0) ? 100 : 30 + $urandom_range(6) * 10;
      end

      // The next item or bubble is drawn once the last one was taken
      if (advance || offered < 0) begin
        if (next_item < int'(item_count) && $urandom_range(99) >= bubble_percent) begin
          offered = next_item++;
          offered_info = '{valid: 1'b1, apply: 1'($urandom())};
        end else begin
          offered = -1;
          offered_info = '{valid: 1'b0, apply: 1'($urandom())};
          bubbles++;
        end
      end

      // A stalled cycle sees noise and a random sideband, which the transform must not take
      advance = ($urandom_range(99) < advance_percent);
      if (advance) begin
        info_in = offered_info;
        data_in = (offered >= 0) ? stimulus[offered] : noise();
      end else begin
        info_in = info_t'($urandom());
        data_in = noise();
      end
    end

    repeat (4) @(negedge clk_i);
    advance = 1'b0;
    $display(
        "%s: %0d of %0d items checked, %0d lost at the reset, %0d stalls, %0d bubbles, %0d errors",
        Name, checked, item_count, lost, stalls, bubbles, errors);
    if (checked + lost != item_count) report("items went missing");
    done_o = 1'b1;
  end

endmodule
