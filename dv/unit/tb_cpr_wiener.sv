// Unit testbench of cpr_wiener against vectors from wiener_vectors.py
`include "cpr_typedef.svh"

module tb_cpr_wiener;

  timeunit 1ns; timeprecision 1ps;

  import cpr_pkg::*;

  parameter bit Layout = 1'b0;

  localparam cpr_cfg_t CFG = Layout ? CPR_CFG_LAYOUT : CPR_CFG_DEFAULT;
  localparam int unsigned Lanes = CFG.lanes;
  localparam int unsigned Stages = LatencyWiener;

  `CPR_TYPEDEF_INFO(info_t, Lanes)

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic advance = 1'b0;
  settings_t settings = SettingsReset;
  coef_t [Lanes-1:0] beta = '0;
  info_t info_in = '0;
  logic switch_next = 1'b0;
  cplx_term_t [Lanes-1:0] term = '0;
  info_t info_out;
  cplx_estimate_t [Lanes-1:0] estimate;

  info_t expected_info[1:Stages];
  logic [Stages:1] expected_valid;
  logic advanced;

  int unsigned beats_expected;
  int unsigned beats_checked;
  int unsigned errors;
  int expect_file;

  always #1.389 clk = !clk;

  cpr_wiener #(
      .CFG   (CFG),
      .info_t(info_t)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .advance_i        (advance),
      .settings_i       (settings),
      .beta_i           (beta),
      .info_i           (info_in),
      .est_switch_next_i(switch_next),
      .term_i           (term),
      .info_o           (info_out),
      .estimate_o       (estimate)
  );

  // Sideband reference, as a beat leaves Stages advancing cycles after it entered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_valid <= '0;
      advanced <= 1'b0;
    end else begin
      advanced <= advance;
      if (advance) begin
        expected_valid   <= {expected_valid[Stages-1:1], info_in.valid};
        expected_info[1] <= info_in;
        for (int stage = 2; stage <= Stages; stage++) begin
          expected_info[stage] <= expected_info[stage-1];
        end
      end
    end
  end

  // Output check
  always @(negedge clk) begin
    if (rst_n) begin
      if (info_out.valid !== expected_valid[Stages]) begin
        $error("valid %b, expected %b", info_out.valid, expected_valid[Stages]);
        errors++;
      end else if (info_out.valid && info_out !== expected_info[Stages]) begin
        $error("sideband differs from the input beat's");
        errors++;
      end
      if (advanced && info_out.valid) begin
        check_beat();
      end
    end
  end

  task automatic check_beat();
    int tag;
    int value;
    int mismatches = 0;
    if ($fscanf(expect_file, "%d", tag) != 1) begin
      $error("output beat beyond the expected %0d", beats_expected);
      errors++;
      return;
    end
    if (info_out.frame_start !== Lanes'(tag)) begin
      $error("beat tag %0d, expected %0d", info_out.frame_start, tag);
      errors++;
    end
    for (int component = 0; component < 2; component++) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        logic signed [EstimateWidth-1:0] got;
        void'($fscanf(expect_file, "%d", value));
        got = (component == 0) ? estimate[lane].re : estimate[lane].im;
        if (got !== EstimateWidth'(value)) begin
          if (mismatches < 4) begin
            $error("beat %0d lane %0d %s: %0d, expected %0d", beats_checked, lane,
                   (component == 0) ? "re" : "im", got, value);
          end
          mismatches++;
        end
      end
    end
    if (mismatches != 0) errors++;
    beats_checked++;
  endtask

  // The filter takes the switch flag of the beat behind its input one advancing cycle early, as
  // modulation removal gives it. A second reader runs ahead in the stimulus to find that beat.
  int ahead_file;
  int ahead_line = -1;
  bit ahead_advance = 1'b0;
  bit ahead_switch = 1'b0;
  bit ahead_end = 1'b0;

  function automatic bit next_beat_switches(int cycle);
    string line;
    int fields[4];
    while (!ahead_end && (ahead_line <= cycle || !ahead_advance)) begin
      if ($fgets(line, ahead_file) == 0) begin
        ahead_end = 1'b1;
      end else begin
        ahead_line++;
        void'($sscanf(line, "%d %d %d %d", fields[0], fields[1], fields[2], fields[3]));
        ahead_advance = fields[0] != 0;
        ahead_switch  = fields[1] != 0 && fields[3] != 0;
      end
    end
    return !ahead_end && ahead_switch;
  endfunction

  // Stimulus
  initial begin
    string stim_name;
    string expect_name;
    int stim_file;
    int cycles;
    int value;
    int fields[8];

    if (!$value$plusargs("stim=%s", stim_name) || !$value$plusargs("expect=%s", expect_name)) begin
      $fatal(1, "need +stim= and +expect=");
    end
    stim_file   = $fopen(stim_name, "r");
    expect_file = $fopen(expect_name, "r");
    if (stim_file == 0 || expect_file == 0) begin
      $fatal(1, "cannot open %s or %s", stim_name, expect_name);
    end
    ahead_file = $fopen(stim_name, "r");
    begin
      string count_line;
      if (ahead_file == 0 || $fgets(count_line, ahead_file) == 0) begin
        $fatal(1, "cannot read ahead in %s", stim_name);
      end
    end
    if ($fscanf(
            stim_file, "%d", cycles
        ) != 1 || $fscanf(
            expect_file, "%d", beats_expected
        ) != 1) begin
      $fatal(1, "empty vector file");
    end

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    for (int cycle = 0; cycle < cycles; cycle++) begin
      for (int field = 0; field < 8; field++) begin
        if ($fscanf(stim_file, "%d", fields[field]) != 1) begin
          $fatal(1, "stimulus ends in cycle %0d", cycle);
        end
      end
      advance = fields[0][0];
      switch_next = advance && next_beat_switches(cycle);
      info_in = '0;
      info_in.valid = fields[1][0];
      info_in.near_tag = fields[2][0];
      info_in.est_switch = fields[3][0];
      info_in.restart = fields[4][0];
      info_in.frame_start = Lanes'(fields[5]);
      info_in.pilot_mask = Lanes'($urandom);
      info_in.sym_switch = 1'($urandom);
      settings.lag = 5'(fields[6]);
      settings.u_shift = 4'(fields[7]);
      settings.delta = DeltaWidth'($urandom);
      for (int lane = 0; lane < Lanes; lane++) begin
        void'($fscanf(stim_file, "%d", value));
        beta[lane] = CoefWidth'(value);
      end
      for (int lane = 0; lane < Lanes; lane++) begin
        void'($fscanf(stim_file, "%d", value));
        term[lane].re = TermWidth'(value);
      end
      for (int lane = 0; lane < Lanes; lane++) begin
        void'($fscanf(stim_file, "%d", value));
        term[lane].im = TermWidth'(value);
      end
      @(negedge clk);
    end
    advance = 1'b0;
    repeat (2) @(negedge clk);

    if (beats_checked != beats_expected) begin
      $error("%0d beats came out, %0d expected", beats_checked, beats_expected);
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED tb_cpr_wiener lanes %0d: %0d beats bit-exact", Lanes, beats_checked);
    end else begin
      $error("TEST FAILED tb_cpr_wiener lanes %0d: %0d errors in %0d beats", Lanes, errors,
             beats_checked);
    end
    $finish;
  end

endmodule
