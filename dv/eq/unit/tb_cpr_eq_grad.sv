// Unit testbench of cpr_eq_grad against vectors from grad_vectors.py
module tb_cpr_eq_grad;

  timeunit 1ns; timeprecision 1ps;

  import cpr_eq_pkg::*;

`ifdef CPR_EQ_TB_LAYOUT
  localparam cpr_eq_cfg_t Cfg = CPR_EQ_CFG_LAYOUT;
`else
  localparam cpr_eq_cfg_t Cfg = CPR_EQ_CFG_DEFAULT;
`endif
  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned Taps = Cfg.taps;
  localparam int unsigned WindowSamples = 2 * Lanes + Taps - 2;
  localparam int unsigned SubsetLanes = 2 * subset_pairs(Lanes);
  localparam int unsigned Delay = LatencyFir + LatencyError;
  localparam int unsigned MaxBeats = 8192;
  localparam int unsigned MaxWindows = 128;
  localparam int unsigned TimeoutCycles = 400000;
  localparam int unsigned PhaseCycles = 300;
  localparam int unsigned MoveDelayMax = 40;

  typedef cplx8_t [WindowSamples-1:0] samples_t;
  typedef cplx_error_t [SubsetLanes-1:0] errors_t;
  typedef cplx8_t [SubsetLanes-1:0] outputs_t;
  typedef cplx_grad_t [Filters-1:0][Taps-1:0] grad_bank_t;

  typedef struct packed {
    samples_t x;
    samples_t y;
    errors_t  error_x;
    errors_t  error_y;
    outputs_t out_x;
    outputs_t out_y;
    angle_t   delta;
    angle_t   omega;
  } beat_t;

  typedef struct packed {
    logic los;
    logic reload;
    logic reinit;
    logic signed [AngleWidth-1:0] dtheta;
    logic [PowerWidth-1:0] error_power;
    logic [InputPowerWidth-1:0] input_power;
    angle_t omega;
  } outcome_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic advance = 1'b0;

  window_settings_t window;
  info_t samples_info;
  samples_t x_in;
  samples_t y_in;
  info_t info;
  errors_t error_x;
  errors_t error_y;
  outputs_t out_x;
  outputs_t out_y;
  angle_t theta_diff;
  angle_t omega;
  logic moved = 1'b0;
  logic result_valid;
  window_result_t result;
  grad_bank_t grad;

  beat_t beats[MaxBeats];
  int unsigned beat_count;
  window_settings_t windows[MaxWindows];
  outcome_t outcomes[MaxWindows];
  grad_bank_t grads[MaxWindows];
  logic moves[MaxWindows];
  int unsigned window_count;
  int unsigned window_of_beat[MaxBeats];
  logic first_of_beat[MaxBeats];
  logic last_of_beat[MaxBeats];

  always #1.389 clk = ~clk;

  cpr_eq_grad #(
      .CFG(Cfg)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .advance_i(advance),
      .window_i(window),
      .samples_info_i(samples_info),
      .x_i(x_in),
      .y_i(y_in),
      .info_i(info),
      .error_x_i(error_x),
      .error_y_i(error_y),
      .out_x_i(out_x),
      .out_y_i(out_y),
      .theta_diff_i(theta_diff),
      .omega_i(omega),
      .moved_i(moved),
      .result_valid_o(result_valid),
      .result_o(result),
      .grad_o(grad)
  );

  function automatic logic [31:0] random_word();
    return $urandom();
  endfunction

  // Vector files
  task automatic load(input string directory);
    int fd;
    int fields;
    logic [3:0] window_log;
    logic dd;
    logic [1:0] mode;
    logic freeze;
    logic [19:0] los_threshold;
    logic [19:0] floor_threshold;
    logic [7:0] rho;
    logic centre;
    logic window_moved;
    outcome_t outcome;
    logic los;
    logic reload;
    logic reinit;
    logic [AngleWidth-1:0] dtheta;
    logic [PowerWidth-1:0] error_power;
    logic [InputPowerWidth-1:0] input_power;
    logic [AngleWidth-1:0] omega;
    logic [$bits(samples_t)-1:0] x_word;
    logic [$bits(samples_t)-1:0] y_word;
    logic [$bits(errors_t)-1:0] error_x_word;
    logic [$bits(errors_t)-1:0] error_y_word;
    logic [$bits(outputs_t)-1:0] out_x_word;
    logic [$bits(outputs_t)-1:0] out_y_word;
    logic [AngleWidth-1:0] delta_word;
    logic [AngleWidth-1:0] omega_word;
    logic [$bits(grad_bank_t)-1:0] grad_word;
    beat_t beat;
    window_settings_t settings;
    int unsigned length;

    fd = $fopen({directory, "/windows.hex"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/windows.hex", directory);
    window_count = 0;
    while (!$feof(
        fd
    )) begin
      fields = $fscanf(
          fd,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
          window_log,
          dd,
          mode,
          freeze,
          los_threshold,
          floor_threshold,
          rho,
          centre,
          window_moved,
          los,
          reload,
          reinit,
          dtheta,
          error_power,
          input_power,
          omega,
          grad_word
      );
      outcome = '{
          los: los,
          reload: reload,
          reinit: reinit,
          dtheta: dtheta,
          error_power: error_power,
          input_power: input_power,
          omega: omega
      };
      if (fields == 17) begin
        if (window_count == MaxWindows) $fatal(1, "too many windows");
        for (int unsigned b = 0; b < $bits(window_settings_t); b += 32) begin
          settings[b+:32] = random_word();
        end
        settings.window_log = window_log;
        settings.dd = dd;
        settings.settings.mode = mode_e'(mode);
        settings.settings.freeze = freeze;
        settings.settings.glog = (window_log == WindowLogMax) ? 3'(4 + $urandom_range(3)) :
            3'(window_log - WindowLogMin);
        settings.settings.los_threshold = los_threshold;
        settings.settings.floor_threshold = floor_threshold;
        settings.settings.rho = rho;
        settings.settings.centre = centre;
        windows[window_count] = settings;
        moves[window_count] = window_moved;
        outcomes[window_count] = outcome;
        grads[window_count] = grad_word;
        window_count++;
      end else if (fields > 0 || !$feof(fd)) begin
        $fatal(1, "unparsed window line %0d", window_count + 1);
      end
    end
    $fclose(fd);

    fd = $fopen({directory, "/beats.hex"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/beats.hex", directory);
    beat_count = 0;
    while (!$feof(
        fd
    )) begin
      fields = $fscanf(
          fd,
          "%h %h %h %h %h %h %h %h\n",
          x_word,
          y_word,
          error_x_word,
          error_y_word,
          out_x_word,
          out_y_word,
          delta_word,
          omega_word
      );
      beat = '{
          x: x_word,
          y: y_word,
          error_x: error_x_word,
          error_y: error_y_word,
          out_x: out_x_word,
          out_y: out_y_word,
          delta: delta_word,
          omega: omega_word
      };
      if (fields == 8) begin
        if (beat_count == MaxBeats) $fatal(1, "too many beats");
        beats[beat_count++] = beat;
      end else if (fields > 0 || !$feof(fd)) begin
        $fatal(1, "unparsed beat line %0d", beat_count + 1);
      end
    end
    $fclose(fd);

    if (window_count == 0) $fatal(1, "empty vector files");
    length = 0;
    for (int unsigned w = 0; w < window_count; w++) begin
      for (int unsigned b = 0; b < (1 << windows[w].window_log); b++) begin
        if (length + b >= MaxBeats) $fatal(1, "too many beats for the windows");
        window_of_beat[length+b] = w;
        first_of_beat[length+b]  = (b == 0);
        last_of_beat[length+b]   = (b == (1 << windows[w].window_log) - 1);
      end
      length += 1 << windows[w].window_log;
    end
    if (length != beat_count) $fatal(1, "%0d beats for windows of %0d beats", beat_count, length);
  endtask

  // Upstream pipeline, with the newest sample window and the beat at the error output Delay advances later
  int pipe[Delay];
  int sample_item = -1;
  int error_item = -1;
  int next_beat = 0;
  logic started = 1'b0;

  task automatic drive_samples(input int item);
    info_t tag;
    samples_t noise_x;
    samples_t noise_y;
    for (int unsigned b = 0; b < $bits(samples_t); b += 32) begin
      noise_x[b+:32] = random_word();
      noise_y[b+:32] = random_word();
    end
    tag = '0;
    if (item >= 0) begin
      tag.valid = 1'b1;
      tag.first = first_of_beat[item];
      tag.last = last_of_beat[item];
      x_in = beats[item].x;
      y_in = beats[item].y;
      if (first_of_beat[item]) window = windows[window_of_beat[item]];
    end else begin
      tag.first = 1'($urandom_range(1));
      tag.last = 1'($urandom_range(1));
      x_in = noise_x;
      y_in = noise_y;
    end
    samples_info = tag;
    // Before the first beat the window copy follows the registers
    if (!started) begin
      for (int unsigned b = 0; b < $bits(window_settings_t); b += 32) begin
        window[b+:32] = random_word();
      end
    end
  endtask

  task automatic drive_errors(input int item);
    beat_t noise;
    info_t tag;
    for (int unsigned b = 0; b < $bits(beat_t); b += 32) begin
      noise[b+:32] = random_word();
    end
    tag = '0;
    if (item >= 0) begin
      tag.valid = 1'b1;
      tag.first = first_of_beat[item];
      tag.last = last_of_beat[item];
      noise = beats[item];
    end else begin
      tag.first = 1'($urandom_range(1));
      tag.last  = 1'($urandom_range(1));
    end
    info = tag;
    error_x = noise.error_x;
    error_y = noise.error_y;
    out_x = noise.out_x;
    out_y = noise.out_y;
    theta_diff = noise.delta;
    omega = noise.omega;
  endtask

  // Checks
  int unsigned errors = 0;
  int unsigned results = 0;
  int unsigned stalls = 0;
  int due_window = -1;
  int unsigned due_advances = 0;
  logic result_seen = 1'b0;
  grad_bank_t grad_held;
  logic grad_hold = 1'b0;
  int unsigned move_countdown = 0;
  int unsigned moves_due = 0;
  int unsigned moves_sent = 0;

  task automatic report(input string message);
    errors++;
    if (errors <= 20) $display("%0t: %s", $time, message);
  endtask

  task automatic compare(input int unsigned w);
    window_result_t want;
    want.window = windows[w];
    want.los = outcomes[w].los;
    want.reload = outcomes[w].reload;
    want.reinit = outcomes[w].reinit;
    want.dtheta = outcomes[w].dtheta;
    want.error_power = outcomes[w].error_power;
    want.input_power = outcomes[w].input_power;
    want.omega = outcomes[w].omega;
    if (result.window !== want.window) report($sformatf("window %0d: settings differ", w));
    if ({result.los, result.reload, result.reinit} !== {want.los, want.reload, want.reinit}) begin
      report($sformatf(
             "window %0d: los %b reload %b reinit %b, expected %b %b %b",
             w,
             result.los,
             result.reload,
             result.reinit,
             want.los,
             want.reload,
             want.reinit
             ));
    end
    if (result.dtheta !== want.dtheta) begin
      report($sformatf("window %0d: dtheta %0d, expected %0d", w, result.dtheta, want.dtheta));
    end
    if (result.error_power !== want.error_power) begin
      report($sformatf(
             "window %0d: error power %0d, expected %0d", w, result.error_power, want.error_power));
    end
    if (result.input_power !== want.input_power) begin
      report($sformatf(
             "window %0d: input power %0d, expected %0d", w, result.input_power, want.input_power));
    end
    if (result.omega !== want.omega) begin
      report($sformatf("window %0d: omega %0d, expected %0d", w, result.omega, want.omega));
    end
    for (int unsigned f = 0; f < Filters; f++) begin
      for (int unsigned k = 0; k < Taps; k++) begin
        if (grad[f][k] !== grads[w][f][k]) begin
          report($sformatf(
                 "window %0d filter %0d tap %0d: gradient (%0d, %0d), expected (%0d, %0d)",
                 w,
                 f,
                 k,
                 grad[f][k].re,
                 grad[f][k].im,
                 grads[w][f][k].re,
                 grads[w][f][k].im
                 ));
        end
      end
    end
  endtask

  // The cycle that ends at this edge
  always @(posedge clk) begin
    if (!rst_n) begin
      if (result_valid !== 1'b0) report("result_valid high in reset");
    end else if (started) begin
      if (result_valid === 1'b1) begin
        if (result_seen) report("result_valid high for more than one cycle");
        if (due_window < 0) begin
          report("result without a finished window");
        end else begin
          compare(due_window);
          grad_held = grad;
          grad_hold = 1'b1;
          // The tap bank reports a move some cycles after the result, and before the next one
          if (moves[due_window]) begin
            move_countdown = 1 + $urandom_range(MoveDelayMax - 1);
            moves_due++;
          end
          due_window = -1;
        end
        results++;
      end else if (result_valid !== 1'b0) begin
        report("result_valid unknown");
      end
      result_seen = (result_valid === 1'b1);
      if (grad_hold && grad !== grad_held) report("grad_o changed before the next window ended");

      if (advance) begin
        if (due_window >= 0) begin
          due_advances++;
          if (due_advances > LatencyGrad) begin
            report($sformatf(
                   "window %0d: no result %0d advances after its last beat", due_window, LatencyGrad
                   ));
            due_window = -1;
          end
        end
        // The last beat at the error input moves into the unit at this edge
        if (error_item >= 0 && last_of_beat[error_item]) begin
          if (due_window >= 0) report("two windows due at once");
          due_window = int'(window_of_beat[error_item]);
          due_advances = 1;
          grad_hold = 1'b0;
        end
      end else begin
        stalls++;
      end
    end
  end

  // One-cycle move pulse, in stalls too
  always @(negedge clk) begin
    moved = 1'b0;
    if (move_countdown > 0) begin
      move_countdown--;
      if (move_countdown == 0) begin
        moved = 1'b1;
        moves_sent++;
      end
    end
  end

  initial begin
    string directory;
    int unsigned seed;
    int unsigned cycles;
    int unsigned bubble_percent;
    int unsigned advance_percent;
    logic advanced;

    if (!$value$plusargs("vectors=%s", directory)) $fatal(1, "+vectors=DIR is required");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    load(directory);

    for (int s = 0; s < int'(Delay); s++) pipe[s] = -1;
    drive_samples(-1);
    drive_errors(-1);
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    started = 1'b0;

    // Noise and stalls before the first beat, then the beats with bubbles and stalls
    cycles = 0;
    bubble_percent = 0;
    advance_percent = 100;
    advanced = 1'b0;
    while (results < window_count) begin
      @(negedge clk);
      cycles++;
      if (cycles > TimeoutCycles) begin
        $display("timeout with %0d of %0d results", results, window_count);
        $display("TEST FAILED");
        $fatal(1, "timeout");
      end
      if (cycles % PhaseCycles == 0) begin
        bubble_percent  = $urandom_range(3) * 20;
        advance_percent = 40 + $urandom_range(3) * 20;
      end

      if (advanced) begin
        for (int s = Delay - 1; s > 0; s--) pipe[s] = pipe[s-1];
        pipe[0] = sample_item;
        error_item = pipe[Delay-1];
        if (cycles > 40 && next_beat < int'(beat_count) && $urandom_range(
                99
            ) >= bubble_percent) begin
          sample_item = next_beat++;
          started = 1'b1;
        end else begin
          sample_item = -1;
        end
        drive_samples(sample_item);
        drive_errors(error_item);
      end else if (!started) begin
        drive_samples(-1);
      end

      advance  = ($urandom_range(99) < advance_percent);
      advanced = advance;
    end

    repeat (40) begin
      @(negedge clk);
      advance = 1'b1;
    end
    if (results != window_count)
      report($sformatf("%0d results for %0d windows", results, window_count));
    if (moves_sent != moves_due || moves_due == 0)
      report($sformatf("%0d move pulses sent of %0d due", moves_sent, moves_due));
    $display(
        "tb_cpr_eq_grad lanes %0d: %0d windows, %0d beats in %0d cycles, %0d stalled, %0d moves",
        Lanes, window_count, beat_count, cycles, stalls, moves_sent);
    if (errors != 0) begin
      $display("%0d mismatches", errors);
      $display("TEST FAILED");
      $fatal(1, "FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
