// Unit testbench of cpr_freq against vectors from freq_vectors.py
`include "cpr_typedef.svh"

module tb_cpr_freq;

  import cpr_pkg::*;

  parameter int unsigned Lanes = 48;

  localparam cpr_cfg_t Cfg = '{lanes: Lanes, d_max: 16, gap_slack: 2, k_delay: 18};
  localparam int unsigned Latency = LatencyFreq;

  `CPR_TYPEDEF_INFO(info_t, Lanes)

  typedef cplx8_t [Lanes-1:0] sample_beat_t;
  typedef cplx_symbol_t [Lanes-1:0] symbol_beat_t;
  typedef logic signed [DeltaWidth-1:0] delta_t;
  typedef logic signed [UpdateWidth-1:0] update_t;

  logic clk;
  logic rst_n;
  logic advance;
  settings_t settings;
  info_t info_in;
  sample_beat_t x_in;
  sample_beat_t y_in;
  logic update_valid;
  update_t update;
  info_t info_out;
  symbol_beat_t x_out;
  symbol_beat_t y_out;
  delta_t delta_out;

  cpr_freq #(
      .CFG(Cfg),
      .info_t(info_t)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .advance_i(advance),
      .settings_i(settings),
      .info_i(info_in),
      .x_i(x_in),
      .y_i(y_in),
      .update_valid_i(update_valid),
      .update_i(update),
      .info_o(info_out),
      .x_o(x_out),
      .y_o(y_out),
      .delta_o(delta_out)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Random sideband bits, to see them come out unchanged
  function automatic info_t random_info();
    info_t info;
    for (int bit_index = 0; bit_index < $bits(info_t); bit_index++) begin
      info[bit_index] = 1'($urandom);
    end
    return info;
  endfunction

  initial begin
    string vector_dir;
    int stimulus_file;
    int expected_file;
    int delta_file;
    logic entered;
    delta_t delta_expected;
    int deltas_checked;
    int fields;
    int cycles;
    int checked;
    int errors;
    logic [3:0] reset_flag;
    logic [3:0] advance_flag;
    logic [3:0] valid_flag;
    logic [3:0] switch_flag;
    logic [3:0] keep_flag;
    logic [3:0] restart_flag;
    logic [DeltaWidth-1:0] delta;
    logic [3:0] update_flag;
    logic [UpdateWidth-1:0] update_next;
    sample_beat_t x_next;
    sample_beat_t y_next;
    symbol_beat_t x_expected;
    symbol_beat_t y_expected;
    info_t info_model[Latency];

    cycles = 0;
    checked = 0;
    errors = 0;
    entered = 1'b0;
    deltas_checked = 0;
    if (!$value$plusargs("vectors=%s", vector_dir)) begin
      vector_dir = ".";
    end
    stimulus_file = $fopen({vector_dir, "/freq_stimulus.txt"}, "r");
    expected_file = $fopen({vector_dir, "/freq_expected.txt"}, "r");
    delta_file = $fopen({vector_dir, "/freq_delta.txt"}, "r");
    if (stimulus_file == 0 || expected_file == 0 || delta_file == 0) begin
      $fatal(1, "cannot open vectors in %s", vector_dir);
    end

    // Reset, high first so that every simulator sees the falling edge
    rst_n = 1'b1;
    update_valid = 1'b0;
    update = '0;
    advance = 1'b0;
    settings = SettingsReset;
    info_in = '0;
    x_in = '0;
    y_in = '0;
    for (int stage = 0; stage < Latency; stage++) begin
      info_model[stage] = '0;
    end
    #1 rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    // One stimulus line a cycle, driven at the falling edge
    while (!$feof(
        stimulus_file
    )) begin
      fields = $fscanf(
          stimulus_file,
          "%h %h %h %h %h %h %h %h %h %h %h\n",
          reset_flag,
          advance_flag,
          valid_flag,
          switch_flag,
          keep_flag,
          restart_flag,
          delta,
          update_flag,
          update_next,
          x_next,
          y_next
      );
      if (fields <= 0) begin
        break;
      end
      if (fields != 11) begin
        $fatal(1, "stimulus line %0d has %0d fields", cycles + 1, fields);
      end
      @(negedge clk);
      cycles++;

      // Offset of the beat that entered at the last edge
      if (entered && rst_n) begin
        if ($fscanf(delta_file, "%h\n", delta_expected) != 1) begin
          errors++;
          $error("cycle %0d: beat without an expected offset", cycles);
        end else begin
          deltas_checked++;
          if (delta_out !== delta_expected) begin
            errors++;
            $error("cycle %0d: offset %0d, expected %0d", cycles, delta_out, delta_expected);
          end
        end
      end

      rst_n   = !reset_flag[0];
      advance = advance_flag[0];
      for (int bit_index = 0; bit_index < $bits(settings_t); bit_index++) begin
        settings[bit_index] = 1'($urandom);
      end
      settings.delta = delta;
      settings.keep_delta = keep_flag[0];
      update_valid = update_flag[0];
      update = update_next;
      info_in = random_info();
      info_in.valid = valid_flag[0];
      info_in.est_switch = switch_flag[0];
      info_in.restart = restart_flag[0];
      x_in = x_next;
      y_in = y_next;
      entered = rst_n && advance && info_in.valid;

      if (!rst_n) begin
        for (int stage = 0; stage < Latency; stage++) begin
          info_model[stage] = '0;
        end
        continue;
      end

      // Sideband
      if (info_out !== info_model[Latency-1]) begin
        errors++;
        $error("cycle %0d: sideband %h, expected %h", cycles, info_out, info_model[Latency-1]);
      end

      // Beat taken by the next stage in this cycle
      if (advance && info_out.valid) begin
        fields = $fscanf(expected_file, "%h %h\n", x_expected, y_expected);
        if (fields != 2) begin
          errors++;
          $error("cycle %0d: beat without an expected value", cycles);
        end else begin
          checked++;
          for (int lane = 0; lane < Lanes; lane++) begin
            if (x_out[lane] !== x_expected[lane] || y_out[lane] !== y_expected[lane]) begin
              errors++;
              $error(
                  "cycle %0d lane %0d: x (%0d, %0d) y (%0d, %0d), expected x (%0d, %0d) y (%0d, %0d)",
                  cycles, lane, x_out[lane].re, x_out[lane].im, y_out[lane].re, y_out[lane].im,
                  x_expected[lane].re, x_expected[lane].im, y_expected[lane].re,
                  y_expected[lane].im);
            end
          end
        end
      end

      if (advance) begin
        for (int stage = Latency - 1; stage > 0; stage--) begin
          info_model[stage] = info_model[stage-1];
        end
        info_model[0] = info_in;
      end
    end
    @(negedge clk);

    // Every expected beat must have been seen
    fields = $fscanf(expected_file, "%h %h\n", x_expected, y_expected);
    if (fields == 2) begin
      errors++;
      $error("expected beats left over after %0d checked", checked);
    end
    if (checked == 0) begin
      errors++;
      $error("no beat checked");
    end
    if ($fscanf(delta_file, "%h\n", delta_expected) == 1) begin
      errors++;
      $error("expected offsets left over after %0d checked", deltas_checked);
    end
    $fclose(stimulus_file);
    $fclose(expected_file);
    $fclose(delta_file);

    if (errors == 0) begin
      $display("TEST PASSED tb_cpr_freq: %0d lanes, %0d cycles, %0d beats and %0d offsets checked",
               Lanes, cycles, checked, deltas_checked);
    end else begin
      $fatal(1, "TEST FAILED tb_cpr_freq: %0d errors, %0d beats checked", errors, checked);
    end
    $finish;
  end

endmodule
