// Unit testbench of cpr_unwrap against vectors from unwrap_vectors.py
`include "cpr_typedef.svh"

`ifndef CPR_TB_LANES
`define CPR_TB_LANES 48
`endif

module tb_cpr_unwrap;

  import cpr_pkg::*;

  localparam int unsigned Lanes = `CPR_TB_LANES;
  localparam cpr_cfg_t Cfg = (Lanes == 12) ? CPR_CFG_LAYOUT : CPR_CFG_DEFAULT;
  localparam int unsigned Latency = LatencyUnwrap;
  localparam int unsigned MaxItems = 4096;
  localparam int unsigned TimeoutCycles = 100000;

  `CPR_TYPEDEF_INFO(info_t, Lanes)

  typedef cplx_estimate_t [Lanes-1:0] estimate_beat_t;
  typedef cplx_symbol_t [Lanes-1:0] symbol_beat_t;
  typedef theta_t [Lanes-1:0] theta_beat_t;
  typedef quadrant_t [Lanes-1:0] quadrant_beat_t;

  typedef struct packed {
    info_t info;
    logic signal;
    estimate_beat_t estimate;
    symbol_beat_t x;
    symbol_beat_t y;
  } item_t;

  typedef struct packed {
    logic [1:0] judged_pilots;
    logic [1:0] slip_pilots;
    logic [2:0] pilot_errors;
    logic [ResidualWidth-1:0] residual_num;
    logic [ResidualWidth-1:0] residual_den;
  } monitor_t;

  typedef struct packed {
    theta_beat_t theta;
    quadrant_beat_t quadrant_x;
    quadrant_beat_t quadrant_y;
    logic [2:0] flags;
    monitor_t monitor;
  } result_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic advance = 1'b0;
  info_t info_in;
  logic signal_in;
  estimate_beat_t estimate_in;
  symbol_beat_t x_in;
  symbol_beat_t y_in;
  info_t info_out;
  theta_beat_t theta_out;
  quadrant_beat_t quadrant_x_out;
  quadrant_beat_t quadrant_y_out;
  logic slip_out;
  logic pilot_error_x_out;
  logic pilot_error_y_out;
  monitor_t monitor_out;

  item_t stimulus[MaxItems];
  result_t expected[MaxItems];
  int unsigned stimulus_count;
  int unsigned expected_count;

  always #1.389 clk = ~clk;

  cpr_unwrap #(
      .CFG(Cfg),
      .info_t(info_t)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .advance_i(advance),
      .info_i(info_in),
      .signal_i(signal_in),
      .estimate_i(estimate_in),
      .x_i(x_in),
      .y_i(y_in),
      .info_o(info_out),
      .theta_o(theta_out),
      .quadrant_x_o(quadrant_x_out),
      .quadrant_y_o(quadrant_y_out),
      .slip_o(slip_out),
      .pilot_error_x_o(pilot_error_x_out),
      .pilot_error_y_o(pilot_error_y_out),
      .slip_pilots_o(monitor_out.slip_pilots),
      .pilot_errors_o(monitor_out.pilot_errors),
      .judged_pilots_o(monitor_out.judged_pilots),
      .residual_num_o(monitor_out.residual_num),
      .residual_den_o(monitor_out.residual_den)
  );

  // Vector files
  task automatic load(input string directory);
    int fd;
    int fields;
    logic [$bits(info_t)-1:0] info;
    logic [3:0] signal;
    logic [$bits(estimate_beat_t)-1:0] estimate;
    logic [$bits(symbol_beat_t)-1:0] x;
    logic [$bits(symbol_beat_t)-1:0] y;
    logic [$bits(theta_beat_t)-1:0] theta;
    logic [$bits(quadrant_beat_t)-1:0] quadrant_x;
    logic [$bits(quadrant_beat_t)-1:0] quadrant_y;
    logic [2:0] flags;
    logic [1:0] judged_pilots;
    logic [1:0] slip_pilots;
    logic [2:0] pilot_errors;
    logic [ResidualWidth-1:0] residual_num;
    logic [ResidualWidth-1:0] residual_den;
    fd = $fopen({directory, "/stimulus.hex"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/stimulus.hex", directory);
    stimulus_count = 0;
    while (!$feof(
        fd
    )) begin
      fields = $fscanf(fd, "%h %h %h %h %h\n", info, signal, estimate, x, y);
      if (fields == 5) begin
        if (stimulus_count == MaxItems) $fatal(1, "too many stimulus lines");
        stimulus[stimulus_count++] = {info, signal[0], estimate, x, y};
      end else if (fields > 0) begin
        $fatal(1, "unparsed stimulus line %0d", stimulus_count + 1);
      end else if (!$feof(fd)) begin
        $fatal(1, "unparsed stimulus line %0d", stimulus_count + 1);
      end
    end
    $fclose(fd);
    fd = $fopen({directory, "/expected.hex"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/expected.hex", directory);
    expected_count = 0;
    while (!$feof(
        fd
    )) begin
      fields = $fscanf(
          fd,
          "%h %h %h %h %h %h %h %h %h\n",
          theta,
          quadrant_x,
          quadrant_y,
          flags,
          judged_pilots,
          slip_pilots,
          pilot_errors,
          residual_num,
          residual_den
      );
      if (fields == 9) begin
        if (expected_count == MaxItems) $fatal(1, "too many expected lines");
        expected[
        expected_count++
        ] = {
          theta,
          quadrant_x,
          quadrant_y,
          flags,
          judged_pilots,
          slip_pilots,
          pilot_errors,
          residual_num,
          residual_den
        };
      end else if (fields > 0 || !$feof(fd)) begin
        $fatal(1, "unparsed expected line %0d", expected_count + 1);
      end
    end
    $fclose(fd);
    if (stimulus_count == 0 || expected_count == 0) $fatal(1, "empty vector files");
  endtask

  // Garbage for stalled cycles and for the flush after the last item
  function automatic item_t noise(logic valid);
    item_t item;
    for (int unsigned b = 0; b < $bits(item_t); b += 32) begin
      item[b+:32] = $urandom();
    end
    item.info.valid = valid;
    return item;
  endfunction

  int unsigned errors = 0;
  int unsigned checked = 0;

  task automatic compare(input int unsigned beat);
    result_t want;
    want = expected[beat];
    for (int unsigned k = 0; k < Lanes; k++) begin
      if (theta_out[k] !== want.theta[k]) begin
        errors++;
        if (errors < 20)
          $display(
              "beat %0d lane %0d: theta %0d, expected %0d", beat, k, theta_out[k], want.theta[k]
          );
      end
      if (quadrant_x_out[k] !== want.quadrant_x[k] ||
          quadrant_y_out[k] !== want.quadrant_y[k]) begin
        errors++;
        if (errors < 20) begin
          $display("beat %0d lane %0d: quadrants %0d %0d, expected %0d %0d", beat, k,
                   quadrant_x_out[k], quadrant_y_out[k], want.quadrant_x[k], want.quadrant_y[k]);
        end
      end
    end
    if ({slip_out, pilot_error_y_out, pilot_error_x_out} !== want.flags) begin
      errors++;
      if (errors < 20) begin
        $display("beat %0d: slip, error y, error x %b, expected %b", beat, {
                 slip_out, pilot_error_y_out, pilot_error_x_out}, want.flags);
      end
    end
    if (monitor_out !== want.monitor) begin
      errors++;
      if (errors < 20) begin
        $display(
            "beat %0d: judged %0d, slip pilots %0d, pilot errors %0d, residual %0d / %0d, expected %0d, %0d, %0d, %0d / %0d",
            beat, monitor_out.judged_pilots, monitor_out.slip_pilots, monitor_out.pilot_errors,
            monitor_out.residual_num, monitor_out.residual_den, want.monitor.judged_pilots,
            want.monitor.slip_pilots, want.monitor.pilot_errors, want.monitor.residual_num,
            want.monitor.residual_den);
      end
    end
  endtask

  initial begin
    string directory;
    int unsigned seed;
    int unsigned stall_percent;
    int unsigned cycles;
    int unsigned beat;
    int sources[$];
    int next_item;
    int last_checked;
    item_t item;
    logic [$bits(info_t)+$bits(theta_beat_t)+2*$bits(quadrant_beat_t)+$bits(monitor_t)+2:0] held;

    if (!$value$plusargs("vectors=%s", directory)) $fatal(1, "+vectors=DIR is required");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("stall=%d", stall_percent)) stall_percent = 25;
    void'($urandom(seed));
    load(directory);

    item = noise(1'b1);
    {info_in, signal_in, estimate_in, x_in, y_in} = item;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    next_item = 0;
    last_checked = -1;
    beat = 0;
    cycles = 0;
    while (last_checked != int'(stimulus_count) - 1) begin
      @(negedge clk);
      cycles++;
      if (cycles > TimeoutCycles) $fatal(1, "timeout");

      // Effect of the last edge
      if (cycles > 1) begin
        if (!advance) begin
          if ({info_out, theta_out, quadrant_x_out, quadrant_y_out, slip_out, pilot_error_y_out,
               pilot_error_x_out, monitor_out} !== held) begin
            errors++;
            $display("outputs moved in a stalled cycle");
          end
        end else begin

          sources.push_back(next_item < int'(stimulus_count) ? next_item : -1);
          if (next_item < int'(stimulus_count)) next_item++;

          // The item taken Latency advances ago is at the output
          if (sources.size() >= Latency) begin
            int source;
            source = sources[sources.size()-Latency];
            if (source < 0) begin
              if (info_out.valid !== 1'b0) begin
                errors++;
                $display("a flush cycle gave a valid beat");
              end
            end else begin
              if (info_out !== stimulus[source].info) begin
                errors++;
                if (errors < 20) $display("item %0d: sideband differs", source);
              end
              if (stimulus[source].info.valid) begin
                if (beat >= expected_count) $fatal(1, "more beats than expected values");
                compare(beat++);
                checked++;
              end
              last_checked = source;
            end
          end else if (info_out.valid !== 1'b0) begin
            errors++;
            $display("a valid beat before the pipeline was filled");
          end
        end
      end

      // Drive an item, or noise that a stalled unit must not take
      advance = ($urandom_range(99) >= stall_percent);
      if (advance && next_item < int'(stimulus_count)) begin
        item = stimulus[next_item];
      end else begin
        item = noise(advance ? 1'b0 : 1'($urandom_range(1)));
      end
      {info_in, signal_in, estimate_in, x_in, y_in} = item;
      held = {
        info_out,
        theta_out,
        quadrant_x_out,
        quadrant_y_out,
        slip_out,
        pilot_error_y_out,
        pilot_error_x_out,
        monitor_out
      };

    end

    if (beat != expected_count) begin
      $display("checked %0d beats of %0d", beat, expected_count);
      errors++;
    end
    $display("tb_cpr_unwrap lanes %0d: %0d beats checked, %0d mismatches", Lanes, checked, errors);
    if (errors != 0) $fatal(1, "TEST FAILED tb_cpr_unwrap");
    $display("TEST PASSED tb_cpr_unwrap");
    $finish;
  end

endmodule
