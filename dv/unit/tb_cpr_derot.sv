// Unit testbench of cpr_derot against vectors from derot_vectors.py
`include "cpr_typedef.svh"

`ifndef CPR_TB_LANES
`define CPR_TB_LANES 48
`endif

module tb_cpr_derot;

  import cpr_pkg::*;

  localparam int unsigned Lanes = `CPR_TB_LANES;
  localparam cpr_cfg_t Cfg = (Lanes == 12) ? CPR_CFG_LAYOUT : CPR_CFG_DEFAULT;
  localparam int unsigned Stages = LatencyDerot - 1;
  localparam int unsigned BufferDepth = 2;
  localparam int unsigned MaxItems = 4096;
  localparam int unsigned TimeoutCycles = 200000;
  localparam int unsigned PhaseCycles = 400;

  `CPR_TYPEDEF_INFO(info_t, Lanes)
  `CPR_TYPEDEF_OUT_BEAT(out_beat_t, Lanes)

  typedef cplx_symbol_t [Lanes-1:0] symbol_beat_t;
  typedef theta_t [Lanes-1:0] theta_beat_t;
  typedef quadrant_t [Lanes-1:0] quadrant_beat_t;

  typedef struct packed {
    logic restart;
    logic est_switch;
    logic slip;
    logic pilot_error_y;
    logic pilot_error_x;
  } flags_t;

  typedef struct packed {
    logic sym_switch;
    lane_t lane;
    logic mod_16qam;
    logic differential;
    logic [SampleWidth-2:0] slice_threshold;
  } switch_t;

  typedef struct packed {
    switch_t switch_tag;
    flags_t flags;
    logic [Lanes-1:0] pilot_mask;
    logic [Lanes-1:0] frame_start;
    quadrant_beat_t quadrant_y;
    quadrant_beat_t quadrant_x;
    theta_beat_t theta;
    symbol_beat_t y;
    symbol_beat_t x;
  } item_t;

  typedef enum int unsigned {
    SinkAlways,
    SinkRandom,
    SinkWaitsForValid,
    SinkModes
  } sink_e;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic stall_q;
  logic advance;

  info_t info_in;
  symbol_beat_t x_in;
  symbol_beat_t y_in;
  theta_beat_t theta_in;
  quadrant_beat_t quadrant_x_in;
  quadrant_beat_t quadrant_y_in;
  logic slip_in;
  logic pilot_error_x_in;
  logic pilot_error_y_in;
  settings_t settings;

  logic out_valid;
  logic out_ready = 1'b0;
  out_beat_t out_beat;
  logic stall_request;
  logic apply_done;

  item_t stimulus[MaxItems];
  out_beat_t expected[MaxItems];
  int unsigned stimulus_count;

  always #1.389 clk = ~clk;

  cpr_derot #(
      .CFG(Cfg),
      .info_t(info_t),
      .out_beat_t(out_beat_t)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .advance_i(advance),
      .settings_i(settings),
      .info_i(info_in),
      .x_i(x_in),
      .y_i(y_in),
      .theta_i(theta_in),
      .quadrant_x_i(quadrant_x_in),
      .quadrant_y_i(quadrant_y_in),
      .slip_i(slip_in),
      .pilot_error_x_i(pilot_error_x_in),
      .pilot_error_y_i(pilot_error_y_in),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_beat_o(out_beat),
      .stall_request_o(stall_request),
      .apply_done_o(apply_done)
  );

  // Stall register, as the top builds it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_q <= 1'b1;
    end else begin
      stall_q <= stall_request;
    end
  end

  assign advance = !stall_q;

  // Vector files
  task automatic load(input string directory);
    int fd;
    int fields;
    int unsigned expected_count;
    logic [$bits(switch_t)-1:0] switch_tag;
    logic [$bits(flags_t)-1:0] flags;
    logic [Lanes-1:0] pilot_mask;
    logic [Lanes-1:0] frame_start;
    logic [$bits(quadrant_beat_t)-1:0] quadrant_y;
    logic [$bits(quadrant_beat_t)-1:0] quadrant_x;
    logic [$bits(theta_beat_t)-1:0] theta;
    logic [$bits(symbol_beat_t)-1:0] y;
    logic [$bits(symbol_beat_t)-1:0] x;
    logic [$bits(out_beat_t)-1:0] beat;

    fd = $fopen({directory, "/stimulus.hex"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/stimulus.hex", directory);
    stimulus_count = 0;
    while (!$feof(
        fd
    )) begin
      fields = $fscanf(
          fd,
          "%h %h %h %h %h %h %h %h %h\n",
          switch_tag,
          flags,
          pilot_mask,
          frame_start,
          quadrant_y,
          quadrant_x,
          theta,
          y,
          x
      );
      if (fields == 9) begin
        if (stimulus_count == MaxItems) $fatal(1, "too many stimulus lines");
        stimulus[
        stimulus_count++
        ] = {
          switch_tag, flags, pilot_mask, frame_start, quadrant_y, quadrant_x, theta, y, x
        };
      end else if (fields > 0 || !$feof(fd)) begin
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
      fields = $fscanf(fd, "%h\n", beat);
      if (fields == 1) begin
        if (expected_count == MaxItems) $fatal(1, "too many expected lines");
        expected[expected_count++] = beat;
      end else if (fields > 0 || !$feof(fd)) begin
        $fatal(1, "unparsed expected line %0d", expected_count + 1);
      end
    end
    $fclose(fd);

    if (stimulus_count == 0) $fatal(1, "empty vector files");
    if (expected_count != stimulus_count) begin
      $fatal(1, "%0d stimulus lines but %0d expected", stimulus_count, expected_count);
    end
  endtask

  // Timing reference, the item index per stage register or -1 for a bubble
  int pipe[Stages];

  // Inputs, from an item or from noise
  function automatic item_t noise();
    item_t item;
    for (int unsigned b = 0; b < $bits(item_t); b += 32) begin
      item[b+:32] = $urandom();
    end
    return item;
  endfunction

  // We hold the shadow settings still only while a switching beat is between the input and the third
  // stage, and drive noise otherwise, so that a read at any other time shows up as a mismatch.
  function automatic settings_t shadow_settings(input item_t item, input logic from_stimulus);
    settings_t value;
    switch_t held;
    int holders;
    for (int unsigned b = 0; b < $bits(settings_t); b += 32) begin
      value[b+:32] = $urandom();
    end
    holders = 0;
    if (from_stimulus && item.switch_tag.sym_switch) begin
      held = item.switch_tag;
      holders++;
    end
    for (int s = 0; s < Stages - 1; s++) begin
      if (pipe[s] >= 0 && stimulus[pipe[s]].switch_tag.sym_switch) begin
        if (holders > 0 && stimulus[pipe[s]].switch_tag != held) begin
          $fatal(1, "two symbol switches in flight, the vectors space them too closely");
        end
        held = stimulus[pipe[s]].switch_tag;
        holders++;
      end
    end
    if (holders > 0) begin
      value.mod_16qam = held.mod_16qam;
      value.differential = held.differential;
      value.slice_threshold = held.slice_threshold;
    end
    return value;
  endfunction

  task automatic drive(input item_t item, input logic valid, input logic from_stimulus);
    info_t info;
    for (int unsigned b = 0; b < $bits(info_t); b += 32) begin
      info[b+:32] = $urandom();
    end
    info.valid = valid;
    if (from_stimulus) begin
      info.sym_switch = item.switch_tag.sym_switch;
      info.sym_switch_lane = item.switch_tag.lane;
    end
    info.est_switch = item.flags.est_switch;
    info.restart = item.flags.restart;
    info.pilot_mask = item.pilot_mask;
    info.frame_start = item.frame_start;
    info_in = info;
    slip_in = item.flags.slip;
    pilot_error_y_in = item.flags.pilot_error_y;
    pilot_error_x_in = item.flags.pilot_error_x;
    quadrant_y_in = item.quadrant_y;
    quadrant_x_in = item.quadrant_x;
    theta_in = item.theta;
    y_in = item.y;
    x_in = item.x;
    settings = shadow_settings(item, from_stimulus);
  endtask

  // Timing reference, in which beats advance through Stages registers and enter the buffer
  int buffer[$];
  int offered = -1;
  int next_item = 0;
  int unsigned delivered = 0;
  int unsigned errors = 0;
  int unsigned pushes = 0;
  int unsigned stalls = 0;
  int unsigned apply_pulses = 0;
  logic running = 1'b0;
  logic valid_seen = 1'b0;

  task automatic report(input string message);
    errors++;
    if (errors <= 20) $display("%0t: %s", $time, message);
  endtask

  task automatic compare(input int unsigned index);
    out_beat_t want;
    want = expected[index];
    if (out_beat === want) return;
    if ({out_beat.slip, out_beat.pilot_error_y, out_beat.pilot_error_x} !==
        {want.slip, want.pilot_error_y, want.pilot_error_x}) begin
      report($sformatf("beat %0d: flags differ", index));
    end
    if (out_beat.pilot_mask !== want.pilot_mask || out_beat.frame_start !== want.frame_start) begin
      report($sformatf("beat %0d: pilot mask or frame start differs", index));
    end
    for (int unsigned k = 0; k < Lanes; k++) begin
      if (out_beat.soft_x[k] !== want.soft_x[k] || out_beat.hard_x[k] !== want.hard_x[k]) begin
        report($sformatf(
               "beat %0d lane %0d: x soft (%0d, %0d) hard %h, expected (%0d, %0d) hard %h",
               index,
               k,
               out_beat.soft_x[k].re,
               out_beat.soft_x[k].im,
               out_beat.hard_x[k],
               want.soft_x[k].re,
               want.soft_x[k].im,
               want.hard_x[k]
               ));
      end
      if (out_beat.soft_y[k] !== want.soft_y[k] || out_beat.hard_y[k] !== want.hard_y[k]) begin
        report($sformatf(
               "beat %0d lane %0d: y soft (%0d, %0d) hard %h, expected (%0d, %0d) hard %h",
               index,
               k,
               out_beat.soft_y[k].re,
               out_beat.soft_y[k].im,
               out_beat.hard_y[k],
               want.soft_y[k].re,
               want.soft_y[k].im,
               want.hard_y[k]
               ));
      end
    end
  endtask

  // Check the cycle that ends at this edge, then step the reference
  always @(posedge clk) begin
    if (!rst_n) begin
      if (out_valid !== 1'b0) report("out_valid high in reset");
    end else if (running) begin
      logic pop;
      logic push;
      int unsigned occupancy;
      int leaving;

      leaving = pipe[Stages-1];
      pop = out_valid && out_ready;
      push = advance && leaving >= 0;

      if (out_valid !== (buffer.size() != 0)) begin
        report($sformatf("out_valid %b with %0d beats due", out_valid, buffer.size()));
      end else if (out_valid) begin
        compare(buffer[0]);
      end

      if (apply_done !== (push ? stimulus[leaving].flags.est_switch : 1'b0)) begin
        report($sformatf("apply_done %b, beat %0d pushed %b", apply_done, leaving, push));
      end
      apply_pulses += int'(apply_done === 1'b1);

      occupancy = buffer.size() + int'(push) - int'(pop && buffer.size() != 0);
      if (occupancy > BufferDepth) report("the buffer would overflow");
      if (stall_request !== (occupancy == BufferDepth)) begin
        report($sformatf(
               "stall_request %b with %0d beats at the end of the cycle", stall_request, occupancy
               ));
      end

      if (pop && buffer.size() != 0) begin
        if (buffer[0] != int'(delivered)) report($sformatf("beat %0d out of order", buffer[0]));
        delivered++;
        void'(buffer.pop_front());
      end
      if (push) begin
        buffer.push_back(leaving);
        pushes++;
      end
      if (advance) begin
        for (int s = Stages - 1; s > 0; s--) begin
          pipe[s] = pipe[s-1];
        end
        pipe[0] = offered;
      end else begin
        stalls++;
      end
      valid_seen = out_valid;
    end
  end

  initial begin
    string directory;
    int unsigned seed;
    int unsigned cycles;
    int unsigned bubble_percent;
    int unsigned ready_percent;
    sink_e sink;

    if (!$value$plusargs("vectors=%s", directory)) $fatal(1, "+vectors=DIR is required");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    load(directory);

    for (int s = 0; s < Stages; s++) pipe[s] = -1;
    // A falling edge after time 0, so that every simulator runs the asynchronous reset
    #1 rst_n = 1'b0;
    drive(noise(), 1'b1, 1'b0);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    running = 1'b1;

    cycles = 0;
    sink = SinkAlways;
    bubble_percent = 0;
    ready_percent = 100;
    while (delivered < stimulus_count) begin
      @(negedge clk);
      cycles++;
      if (cycles > TimeoutCycles) begin
        $display("timeout with %0d of %0d beats delivered", delivered, stimulus_count);
        $display("TEST FAILED");
        $fatal(1, "timeout");
      end

      // New traffic pattern every phase
      if (cycles % PhaseCycles == 0) begin
        sink = sink_e'((cycles / PhaseCycles) % SinkModes);
        bubble_percent = $urandom_range(3) * 30;
        ready_percent = (sink == SinkAlways) ? 100 : 10 + $urandom_range(8) * 10;
      end

      // Source, an item in an advancing cycle and otherwise noise that must not be taken
      if (advance && next_item < int'(stimulus_count) && $urandom_range(99) >= bubble_percent) begin
        drive(stimulus[next_item], 1'b1, 1'b1);
        offered = next_item++;
      end else begin
        drive(noise(), advance ? 1'b0 : 1'($urandom_range(1)), 1'b0);
        offered = -1;
      end

      // Sink
      unique case (sink)
        SinkAlways: out_ready = 1'b1;
        SinkRandom: out_ready = ($urandom_range(99) < ready_percent);
        default: out_ready = valid_seen && ($urandom_range(99) < ready_percent);
      endcase
    end

    repeat (8) @(negedge clk);
    if (out_valid !== 1'b0 || buffer.size() != 0) report("beats left after the last one");
    if (pushes != stimulus_count) report($sformatf("%0d beats pushed", pushes));
    $display("tb_cpr_derot lanes %0d: %0d beats in %0d cycles, %0d stalled, %0d apply pulses",
             Lanes, delivered, cycles, stalls, apply_pulses);
    if (errors != 0) begin
      $display("%0d mismatches", errors);
      $display("TEST FAILED");
      $fatal(1, "FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
