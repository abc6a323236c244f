// Unit testbench of cpr_modrem against vectors from modrem_vectors.py
`include "cpr_typedef.svh"

module tb_cpr_modrem;

  import cpr_pkg::*;

  parameter int unsigned Lanes = 48;

  localparam cpr_cfg_t Cfg = '{lanes: Lanes, d_max: 16, gap_slack: 2, k_delay: 18};
  localparam int unsigned Latency = LatencyModrem;

  `CPR_TYPEDEF_INFO(info_t, Lanes)

  typedef cplx_symbol_t [Lanes-1:0] symbol_beat_t;
  typedef cplx_term_t [Lanes-1:0] term_beat_t;

  logic clk;
  logic rst_n;
  logic advance;
  settings_t settings;
  info_t info_in;
  symbol_beat_t x_in;
  symbol_beat_t y_in;
  info_t info_out;
  term_beat_t term_out;

  cpr_modrem #(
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
      .info_o(info_out),
      .term_o(term_out)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Random sideband and settings bits, to see them come out unchanged or ignored
  function automatic info_t random_info();
    info_t info;
    for (int bit_index = 0; bit_index < $bits(info_t); bit_index++) begin
      info[bit_index] = 1'($urandom);
    end
    return info;
  endfunction

  function automatic settings_t random_settings();
    settings_t value;
    for (int bit_index = 0; bit_index < $bits(settings_t); bit_index++) begin
      value[bit_index] = 1'($urandom);
    end
    return value;
  endfunction

  initial begin
    string vector_dir;
    int stimulus_file;
    int expected_file;
    int fields;
    int cycles;
    int checked;
    int errors;
    logic [3:0] reset_flag;
    logic [3:0] advance_flag;
    logic [3:0] valid_flag;
    logic [3:0] est_switch_flag;
    logic [3:0] sym_switch_flag;
    lane_t switch_lane;
    logic [3:0] u_shift;
    logic [3:0] mod_16qam;
    logic [RingWidth-1:0] ring_inner;
    logic [RingWidth-1:0] ring_outer;
    logic [3:0] outer_shift;
    symbol_beat_t x_next;
    symbol_beat_t y_next;
    term_beat_t term_expected;
    info_t info_model[Latency];

    cycles  = 0;
    checked = 0;
    errors  = 0;
    if (!$value$plusargs("vectors=%s", vector_dir)) begin
      vector_dir = ".";
    end
    stimulus_file = $fopen({vector_dir, "/modrem_stimulus.txt"}, "r");
    expected_file = $fopen({vector_dir, "/modrem_expected.txt"}, "r");
    if (stimulus_file == 0 || expected_file == 0) begin
      $fatal(1, "cannot open vectors in %s", vector_dir);
    end

    // Reset, with a falling edge that an event-driven start at 0 would miss
    rst_n = 1'b1;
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
          "%h %h %h %h %h %h %h %h %h %h %h %h %h\n",
          reset_flag,
          advance_flag,
          valid_flag,
          est_switch_flag,
          sym_switch_flag,
          switch_lane,
          u_shift,
          mod_16qam,
          ring_inner,
          ring_outer,
          outer_shift,
          x_next,
          y_next
      );
      if (fields <= 0) begin
        break;
      end
      if (fields != 13) begin
        $fatal(1, "stimulus line %0d has %0d fields", cycles + 1, fields);
      end
      @(negedge clk);
      cycles++;

      rst_n = !reset_flag[0];
      advance = advance_flag[0];
      settings = random_settings();
      settings.u_shift = u_shift;
      settings.mod_16qam = mod_16qam[0];
      settings.ring_inner = ring_inner;
      settings.ring_outer = ring_outer;
      settings.outer_shift = outer_shift[2:0];
      info_in = random_info();
      info_in.valid = valid_flag[0];
      info_in.est_switch = est_switch_flag[0];
      info_in.sym_switch = sym_switch_flag[0];
      info_in.sym_switch_lane = switch_lane;
      x_in = x_next;
      y_in = y_next;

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
        fields = $fscanf(expected_file, "%h\n", term_expected);
        if (fields != 1) begin
          errors++;
          $error("cycle %0d: beat without an expected value", cycles);
        end else begin
          checked++;
          for (int lane = 0; lane < Lanes; lane++) begin
            if (term_out[lane] !== term_expected[lane]) begin
              errors++;
              $error("cycle %0d lane %0d: U (%0d, %0d), expected (%0d, %0d)", cycles, lane,
                     term_out[lane].re, term_out[lane].im, term_expected[lane].re,
                     term_expected[lane].im);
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
    fields = $fscanf(expected_file, "%h\n", term_expected);
    if (fields == 1) begin
      errors++;
      $error("expected beats left over after %0d checked", checked);
    end
    if (checked == 0) begin
      errors++;
      $error("no beat checked");
    end
    $fclose(stimulus_file);
    $fclose(expected_file);

    if (errors == 0) begin
      $display("TEST PASSED tb_cpr_modrem: %0d lanes, %0d cycles, %0d beats checked", Lanes,
               cycles, checked);
    end else begin
      $fatal(1, "TEST FAILED tb_cpr_modrem: %0d errors, %0d beats checked", errors, checked);
    end
    $finish;
  end

endmodule
