// Unit testbench of cpr_eq_taps against vectors from taps_vectors.py
module tb_cpr_eq_taps;

  timeunit 1ns; timeprecision 1ps;

  import cpr_eq_pkg::*;

`ifdef CPR_EQ_TB_LAYOUT
  localparam cpr_eq_cfg_t Cfg = CPR_EQ_CFG_LAYOUT;
`else
  localparam cpr_eq_cfg_t Cfg = CPR_EQ_CFG_DEFAULT;
`endif
  localparam int unsigned Taps = Cfg.taps;
  localparam int unsigned TapCount = Filters * Taps;
  localparam int unsigned TapIndexWidth = $clog2(TapCount);
  localparam int unsigned MaxCycles = 100000;
  localparam int unsigned MaxResults = 512;

  typedef cplx_grad_t [Filters-1:0][Taps-1:0] grad_bank_t;
  typedef cplx_tap_t [Filters-1:0][Taps-1:0] tap_bank_t;

  typedef struct packed {
    logic accept;
    logic last;
    logic report;
    logic freeze;
    logic result;
    logic tap_reset;
    logic write_re;
    logic write_im;
    logic [7:0] index;
    acc_t wdata;
  } step_t;

  typedef struct packed {
    logic pending;
    logic report_valid;
    report_t report;
    logic rdata_valid;
    cplx_acc_t rdata;
    tap_bank_t taps;
    logic restart;
    logic moved;
  } outcome_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  logic accept;
  logic accept_last;
  logic accept_report;
  window_settings_t window;
  logic result_valid;
  window_result_t result;
  grad_bank_t grad;
  logic tap_reset;
  logic [TapIndexWidth-1:0] tap_index;
  logic tap_write_re;
  logic tap_write_im;
  acc_t tap_wdata;
  cplx_acc_t tap_rdata;
  logic pending;
  tap_bank_t taps;
  logic report_valid;
  report_t report_out;
  logic auto_restart;
  logic moved;

  step_t steps[MaxCycles];
  outcome_t outcomes[MaxCycles];
  int unsigned step_count;
  window_result_t results[MaxResults];
  grad_bank_t grads[MaxResults];
  int result_of_step[MaxCycles];

  always #1.389 clk = ~clk;

  cpr_eq_taps #(
      .CFG(Cfg)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .accept_i(accept),
      .accept_last_i(accept_last),
      .accept_report_i(accept_report),
      .window_i(window),
      .result_valid_i(result_valid),
      .result_i(result),
      .grad_i(grad),
      .tap_reset_i(tap_reset),
      .tap_index_i(tap_index),
      .tap_write_re_i(tap_write_re),
      .tap_write_im_i(tap_write_im),
      .tap_wdata_i(tap_wdata),
      .tap_rdata_o(tap_rdata),
      .pending_o(pending),
      .taps_o(taps),
      .report_valid_o(report_valid),
      .report_o(report_out),
      .auto_restart_o(auto_restart),
      .moved_o(moved)
  );

  function automatic logic [31:0] random_word();
    return $urandom();
  endfunction

  // Vector files
  task automatic load(input string directory);
    int fd;
    int fields;
    int unsigned result_count;
    int code;
    logic freeze;
    logic dd;
    logic [3:0] window_log;
    logic [4:0] mu_cma;
    logic [4:0] mu_dd;
    logic [4:0] lambda;
    logic [3:0] xy_shift;
    logic xy_align;
    logic centre;
    logic [CentreLimitWidth-1:0] centre_tc;
    logic [CentreLimitWidth-1:0] centre_td;
    logic los;
    logic reload;
    logic reinit;
    logic [AngleWidth-1:0] dtheta;
    logic [PowerWidth-1:0] error_power;
    logic [InputPowerWidth-1:0] input_power;
    logic [AngleWidth-1:0] omega;
    logic [$bits(grad_bank_t)-1:0] grad_word;
    step_t step;
    outcome_t outcome;
    logic accept_bit;
    logic last_bit;
    logic report_bit;
    logic freeze_bit;
    logic result_bit;
    logic reset_bit;
    logic write_re_bit;
    logic write_im_bit;
    logic [7:0] index_word;
    logic [AccWidth-1:0] wdata_word;
    logic pending_bit;
    logic report_valid_bit;
    logic rdata_valid_bit;
    logic restart_bit;
    logic moved_bit;
    logic shift_bit;
    logic measured_bit;
    logic [CentroidWidth-1:0] centroid_x;
    logic [CentroidWidth-1:0] centroid_y;
    logic [AccWidth-1:0] rdata_re;
    logic [AccWidth-1:0] rdata_im;
    logic [$bits(tap_bank_t)-1:0] taps_word;
    window_result_t value;
    int pending_result;

    fd = $fopen({directory, "/stimulus.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/stimulus.txt", directory);
    step_count = 0;
    result_count = 0;
    pending_result = -1;
    while (!$feof(
        fd
    )) begin
      code = $fgetc(fd);
      if (code == "R") begin
        fields = $fscanf(
            fd,
            " %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
            freeze,
            dd,
            window_log,
            mu_cma,
            mu_dd,
            lambda,
            xy_shift,
            xy_align,
            centre,
            centre_tc,
            centre_td,
            los,
            reload,
            reinit,
            dtheta,
            error_power,
            input_power,
            omega,
            grad_word
        );
        if (fields != 19) $fatal(1, "unparsed result line before cycle %0d", step_count);
        if (result_count == MaxResults) $fatal(1, "too many results");
        for (int unsigned b = 0; b < $bits(window_result_t); b += 32) begin
          value[b+:32] = random_word();
        end
        value.window.settings.freeze = freeze;
        value.window.dd = dd;
        value.window.window_log = window_log;
        value.window.settings.mu_cma = mu_cma;
        value.window.settings.mu_dd = mu_dd;
        value.window.settings.lambda = lambda;
        value.window.settings.xy_shift = xy_shift;
        value.window.settings.xy_align = xy_align;
        value.window.settings.centre = centre;
        value.window.settings.centre_tc = centre_tc;
        value.window.settings.centre_td = centre_td;
        value.los = los;
        value.reload = reload;
        value.reinit = reinit;
        value.dtheta = dtheta;
        value.error_power = error_power;
        value.input_power = input_power;
        value.omega = omega;
        results[result_count] = value;
        grads[result_count] = grad_word;
        pending_result = int'(result_count);
        result_count++;
      end else if (code == "C") begin
        fields = $fscanf(
            fd,
            " %h %h %h %h %h %h %h %h %h %h\n",
            accept_bit,
            last_bit,
            report_bit,
            freeze_bit,
            result_bit,
            reset_bit,
            write_re_bit,
            write_im_bit,
            index_word,
            wdata_word
        );
        step = '{
            accept: accept_bit,
            last: last_bit,
            report: report_bit,
            freeze: freeze_bit,
            result: result_bit,
            tap_reset: reset_bit,
            write_re: write_re_bit,
            write_im: write_im_bit,
            index: index_word,
            wdata: wdata_word
        };
        if (fields != 10) $fatal(1, "unparsed cycle line %0d", step_count + 1);
        if (step_count == MaxCycles) $fatal(1, "too many cycles");
        if (step.result && pending_result < 0)
          $fatal(1, "cycle %0d: result without data", step_count);
        result_of_step[step_count] = step.result ? pending_result : -1;
        pending_result = -1;
        steps[step_count++] = step;
      end else if (code != -1) begin
        $fatal(1, "unparsed line before cycle %0d", step_count + 1);
      end
    end
    $fclose(fd);

    fd = $fopen({directory, "/expected.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/expected.txt", directory);
    for (int unsigned c = 0; c < step_count; c++) begin
      fields = $fscanf(
          fd,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
          pending_bit,
          report_valid_bit,
          los,
          reload,
          reinit,
          shift_bit,
          measured_bit,
          centroid_x,
          centroid_y,
          error_power,
          omega,
          rdata_valid_bit,
          rdata_re,
          rdata_im,
          taps_word,
          restart_bit,
          moved_bit
      );
      outcome.pending = pending_bit;
      outcome.report_valid = report_valid_bit;
      outcome.report = '{
          los: los,
          reload: reload,
          reinit: reinit,
          shift: shift_bit,
          measured: measured_bit,
          centroid_x: centroid_x,
          centroid_y: centroid_y,
          error_power: error_power,
          omega: omega
      };
      outcome.rdata_valid = rdata_valid_bit;
      outcome.rdata = '{re: rdata_re, im: rdata_im};
      outcome.taps = taps_word;
      outcome.restart = restart_bit;
      outcome.moved = moved_bit;
      if (fields != 17) $fatal(1, "unparsed expected line %0d", c + 1);
      outcomes[c] = outcome;
    end
    $fclose(fd);
    if (step_count == 0) $fatal(1, "empty vector files");
  endtask

  // Inputs of one cycle, with noise wherever the unit must not look
  task automatic drive(input int unsigned c);
    step_t step;
    window_settings_t noise_window;
    window_result_t noise_result;
    step = steps[c];
    for (int unsigned b = 0; b < $bits(window_settings_t); b += 32) begin
      noise_window[b+:32] = random_word();
    end
    for (int unsigned b = 0; b < $bits(window_result_t); b += 32) begin
      noise_result[b+:32] = random_word();
    end
    accept = step.accept;
    accept_last = step.last;
    accept_report = step.report;
    noise_window.settings.freeze = step.freeze;
    window = noise_window;
    result_valid = step.result;
    if (step.result) begin
      result = results[result_of_step[c]];
      grad   = grads[result_of_step[c]];
    end else begin
      result = noise_result;
    end
    tap_reset = step.tap_reset;
    tap_index = TapIndexWidth'(step.index);
    tap_write_re = step.write_re;
    tap_write_im = step.write_im;
    tap_wdata = (step.write_re || step.write_im) ? step.wdata : acc_t'(random_word());
  endtask

  int unsigned errors = 0;
  int unsigned restarts = 0;
  int unsigned reports = 0;
  int unsigned moves = 0;
  int unsigned shifts = 0;

  task automatic report(input string message);
    errors++;
    if (errors <= 20) $display("%0t: %s", $time, message);
  endtask

  task automatic check(input int unsigned c);
    outcome_t want;
    want = outcomes[c];
    if (pending !== want.pending)
      report($sformatf("cycle %0d: pending %b, expected %b", c, pending, want.pending));
    if (report_valid !== want.report_valid) begin
      report($sformatf("cycle %0d: report_valid %b, expected %b", c, report_valid, want.report_valid
             ));
    end else if (want.report_valid && report_out !== want.report) begin
      report($sformatf("cycle %0d: report %h, expected %h", c, report_out, want.report));
    end
    reports += int'(report_valid === 1'b1);
    shifts += int'(report_valid === 1'b1 && report_out.shift === 1'b1);
    if (moved !== want.moved) begin
      report($sformatf("cycle %0d: moved %b, expected %b", c, moved, want.moved));
    end
    moves += int'(moved === 1'b1);
    if (auto_restart !== want.restart) begin
      report($sformatf("cycle %0d: auto_restart %b, expected %b", c, auto_restart, want.restart));
    end
    restarts += int'(auto_restart === 1'b1);
    if (want.rdata_valid && tap_rdata !== want.rdata) begin
      report($sformatf(
             "cycle %0d: tap %0d reads %h, expected %h", c, tap_index, tap_rdata, want.rdata));
    end
    if (taps !== want.taps) begin
      for (int unsigned index = 0; index < TapCount; index++) begin
        if (taps[index/Taps][index%Taps] !== want.taps[index/Taps][index%Taps]) begin
          report($sformatf(
                 "cycle %0d: FIR tap %0d reads %h, expected %h",
                 c,
                 index,
                 taps[index/Taps][index%Taps],
                 want.taps[index/Taps][index%Taps]
                 ));
        end
      end
    end
  endtask

  initial begin
    string directory;
    int unsigned seed;

    if (!$value$plusargs("vectors=%s", directory)) $fatal(1, "+vectors=DIR is required");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    load(directory);

    drive(0);
    accept = 1'b0;
    accept_last = 1'b0;
    accept_report = 1'b0;
    result_valid = 1'b0;
    tap_reset = 1'b0;
    tap_write_re = 1'b0;
    tap_write_im = 1'b0;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned c = 0; c < step_count; c++) begin
      @(negedge clk);
      drive(c);
      #1;
      check(c);
    end

    @(negedge clk);
    accept = 1'b0;
    accept_last = 1'b0;
    accept_report = 1'b0;
    result_valid = 1'b0;
    tap_reset = 1'b0;
    tap_write_re = 1'b0;
    tap_write_im = 1'b0;
    repeat (4) @(negedge clk);
    $display("tb_cpr_eq_taps: %0d cycles, %0d reports, %0d restarts, %0d moves, %0d reported moves",
             step_count, reports, restarts, moves, shifts);
    if (errors != 0) begin
      $display("%0d mismatches", errors);
      $display("TEST FAILED");
      $fatal(1, "FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
