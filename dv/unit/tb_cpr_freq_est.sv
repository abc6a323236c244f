// Unit testbench of cpr_freq_est against vectors from freq_est_vectors.py
`include "cpr_typedef.svh"

module tb_cpr_freq_est;

  import cpr_pkg::*;

  parameter int unsigned Lanes = 48;

  localparam cpr_cfg_t Cfg = '{lanes: Lanes, d_max: 16, gap_slack: 2, k_delay: 18};
  localparam int unsigned MaxBeats = 4096;

  `CPR_TYPEDEF_INFO(info_t, Lanes)

  typedef cplx_term_t [Lanes-1:0] term_beat_t;
  typedef logic signed [UpdateWidth-1:0] update_t;

  logic clk;
  logic rst_n;
  logic advance;
  settings_t settings;
  info_t info_in;
  term_beat_t term_in;
  logic update_valid;
  update_t update;
  logic signal;
  logic signal_present;

  cpr_freq_est #(
      .CFG(Cfg),
      .info_t(info_t)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .advance_i(advance),
      .settings_i(settings),
      .info_i(info_in),
      .term_i(term_in),
      .update_valid_o(update_valid),
      .update_o(update),
      .signal_o(signal),
      .signal_present_o(signal_present)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic info_t random_info();
    info_t info;
    for (int bit_index = 0; bit_index < $bits(info_t); bit_index++) begin
      info[bit_index] = 1'($urandom);
    end
    return info;
  endfunction

  // Expected values, by beat in accepted order
  logic expected_signal[MaxBeats];
  update_t expected_update[MaxBeats];
  int unsigned expected_count;

  task automatic load_expected(input string vector_dir);
    int fd;
    int fields;
    logic [3:0] flag;
    logic [UpdateWidth-1:0] value;
    fd = $fopen({vector_dir, "/freq_est_expected.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/freq_est_expected.txt", vector_dir);
    expected_count = 0;
    while (!$feof(
        fd
    )) begin
      fields = $fscanf(fd, "%h %h\n", flag, value);
      if (fields == 2) begin
        if (expected_count == MaxBeats) $fatal(1, "too many expected lines");
        expected_signal[expected_count] = flag[0];
        expected_update[expected_count] = value;
        expected_count++;
      end else if (fields > 0 || !$feof(fd)) begin
        $fatal(1, "unparsed expected line %0d", expected_count + 1);
      end
    end
    $fclose(fd);
    if (expected_count == 0) $fatal(1, "no expected beats");
  endtask

  initial begin
    string vector_dir;
    int stimulus_file;
    int fields;
    int cycles;
    int errors;
    int beats;
    int next_update;
    int advances;
    int entry_advance[MaxBeats];
    int signal_stage[FreqEstSignalDelay];
    logic present_model;
    int signals_checked;
    int updates_checked;
    logic [3:0] reset_flag;
    logic [3:0] advance_flag;
    logic [3:0] valid_flag;
    logic [3:0] switch_flag;
    logic [3:0] restart_flag;
    logic [3:0] loop_flag;
    logic [3:0] gain;
    logic [SignalWidth-1:0] threshold;
    term_beat_t terms;

    cycles = 0;
    errors = 0;
    beats = 0;
    next_update = 0;
    advances = 0;
    signals_checked = 0;
    updates_checked = 0;
    present_model = 1'b0;
    if (!$value$plusargs("vectors=%s", vector_dir)) vector_dir = ".";
    load_expected(vector_dir);
    stimulus_file = $fopen({vector_dir, "/freq_est_stimulus.txt"}, "r");
    if (stimulus_file == 0) $fatal(1, "cannot open %s/freq_est_stimulus.txt", vector_dir);

    // Reset, high first so that every simulator sees the falling edge
    rst_n = 1'b1;
    advance = 1'b0;
    settings = SettingsReset;
    info_in = '0;
    term_in = '0;
    for (int stage = 0; stage < FreqEstSignalDelay; stage++) signal_stage[stage] = -1;
    #1 rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    while (!$feof(
        stimulus_file
    )) begin
      fields = $fscanf(
          stimulus_file,
          "%h %h %h %h %h %h %h %h %h\n",
          reset_flag,
          advance_flag,
          valid_flag,
          switch_flag,
          restart_flag,
          loop_flag,
          gain,
          threshold,
          terms
      );
      if (fields <= 0) break;
      if (fields != 9) $fatal(1, "stimulus line %0d has %0d fields", cycles + 1, fields);
      @(negedge clk);
      cycles++;

      // Registered outputs, after the last edge
      if (rst_n) begin
        if (signal_stage[FreqEstSignalDelay-1] >= 0) begin
          signals_checked++;
          if (signal !== expected_signal[signal_stage[FreqEstSignalDelay-1]]) begin
            errors++;
            $error("cycle %0d beat %0d: signal %b, expected %b", cycles,
                   signal_stage[FreqEstSignalDelay-1], signal,
                   expected_signal[signal_stage[FreqEstSignalDelay-1]]);
          end
        end
        if (signal_present !== present_model) begin
          errors++;
          $error("cycle %0d: signal present %b, expected %b", cycles, signal_present,
                 present_model);
        end
      end

      // Inputs of this cycle
      rst_n = !reset_flag[0];
      advance = advance_flag[0];
      info_in = random_info();
      info_in.valid = valid_flag[0];
      info_in.est_switch = switch_flag[0];
      info_in.restart = restart_flag[0];
      settings = SettingsReset;
      for (int bit_index = 0; bit_index < $bits(settings_t); bit_index++) begin
        settings[bit_index] = 1'($urandom);
      end
      settings.loop_enable = loop_flag[0];
      settings.loop_gain = gain[2:0];
      settings.signal_threshold = threshold;
      term_in = terms;
      #1;

      if (!rst_n) begin
        // Beats in flight are lost
        next_update   = beats;
        present_model = 1'b0;
        for (int stage = 0; stage < FreqEstSignalDelay; stage++) signal_stage[stage] = -1;
        continue;
      end

      // Update, one per beat and in order, within the delay
      if (update_valid) begin
        if (!advance) begin
          errors++;
          $error("cycle %0d: update in a stalled cycle", cycles);
        end
        if (next_update >= beats) begin
          errors++;
          $error("cycle %0d: update without a beat", cycles);
        end else begin
          updates_checked++;
          if (update !== expected_update[next_update]) begin
            errors++;
            $error("cycle %0d beat %0d: update %0d, expected %0d", cycles, next_update, update,
                   expected_update[next_update]);
          end
          if (advances - entry_advance[next_update] > int'(FreqEstUpdateDelay)) begin
            errors++;
            $error("cycle %0d beat %0d: update after %0d advancing cycles", cycles, next_update,
                   advances - entry_advance[next_update]);
          end
          next_update++;
        end
      end
      if (advance && next_update < beats &&
          advances - entry_advance[next_update] >= int'(FreqEstUpdateDelay)) begin
        errors++;
        $error("cycle %0d beat %0d: no update within %0d advancing cycles", cycles, next_update,
               FreqEstUpdateDelay);
        next_update++;
      end

      // Edge at the end of this cycle
      if (advance) begin
        for (int stage = FreqEstSignalDelay - 1; stage > 0; stage--) begin
          signal_stage[stage] = signal_stage[stage-1];
        end
        signal_stage[0] = -1;
        if (info_in.valid) begin
          if (beats == int'(expected_count)) $fatal(1, "more beats than expected values");
          signal_stage[0] = beats;
          entry_advance[beats] = advances;
          beats++;
        end
        if (signal_stage[FreqEstSignalDelay-1] >= 0) begin
          present_model = expected_signal[signal_stage[FreqEstSignalDelay-1]];
        end
        advances++;
      end
    end
    $fclose(stimulus_file);
    @(negedge clk);

    if (beats != int'(expected_count)) begin
      errors++;
      $error("%0d beats driven, %0d expected", beats, expected_count);
    end
    if (next_update != beats) begin
      errors++;
      $error("%0d updates of %0d beats seen", next_update, beats);
    end
    if (signals_checked == 0 || updates_checked == 0) begin
      errors++;
      $error("nothing checked");
    end

    if (errors == 0) begin
      $display(
          "TEST PASSED tb_cpr_freq_est: %0d lanes, %0d cycles, %0d flags and %0d updates checked",
          Lanes, cycles, signals_checked, updates_checked);
    end else begin
      $fatal(1, "TEST FAILED tb_cpr_freq_est: %0d errors", errors);
    end
    $finish;
  end

endmodule
