// Unit testbench of cpr_eq_error against vectors from error_vectors.py
module tb_cpr_eq_error;

  import cpr_eq_pkg::*;

`ifdef CPR_EQ_TB_LAYOUT
  localparam cpr_eq_cfg_t Cfg = CPR_EQ_CFG_LAYOUT;
`else
  localparam cpr_eq_cfg_t Cfg = CPR_EQ_CFG_DEFAULT;
`endif
  localparam int unsigned Symbols = 2 * subset_pairs(Cfg.lanes);
  localparam int unsigned Latency = LatencyError;
  localparam int unsigned ErrorLimit = 20;

  typedef cplx_full_t [Symbols-1:0] full_row_t;
  typedef cplx_error_t [Symbols-1:0] error_row_t;
  typedef cplx8_t [Symbols-1:0] out_row_t;

  logic clk;
  logic rst_n;
  logic advance;
  window_settings_t window;
  info_t info_in;
  full_row_t x_in;
  full_row_t y_in;
  info_t info_out;
  error_row_t error_x;
  error_row_t error_y;
  out_row_t out_x;
  out_row_t out_y;
  angle_t theta_diff;
  angle_t omega;

  cpr_eq_error #(
      .CFG(Cfg)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .advance_i(advance),
      .window_i(window),
      .info_i(info_in),
      .x_i(x_in),
      .y_i(y_in),
      .info_o(info_out),
      .error_x_o(error_x),
      .error_y_o(error_y),
      .out_x_o(out_x),
      .out_y_o(out_y),
      .theta_diff_o(theta_diff),
      .omega_o(omega)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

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
    logic [3:0] first_flag;
    logic [3:0] last_flag;
    logic [$bits(window_settings_t)-1:0] window_next;
    logic [$bits(full_row_t)-1:0] x_next;
    logic [$bits(full_row_t)-1:0] y_next;
    logic [$bits(error_row_t)-1:0] error_x_expected;
    logic [$bits(error_row_t)-1:0] error_y_expected;
    logic [$bits(out_row_t)-1:0] out_x_expected;
    logic [$bits(out_row_t)-1:0] out_y_expected;
    logic [AngleWidth-1:0] theta_diff_expected;
    logic [AngleWidth-1:0] omega_expected;
    info_t info_model[Latency];

    cycles  = 0;
    checked = 0;
    errors  = 0;
    if (!$value$plusargs("vectors=%s", vector_dir)) begin
      vector_dir = ".";
    end
    stimulus_file = $fopen({vector_dir, "/error_stimulus.txt"}, "r");
    expected_file = $fopen({vector_dir, "/error_expected.txt"}, "r");
    if (stimulus_file == 0 || expected_file == 0) begin
      $display("TEST FAILED tb_cpr_eq_error: cannot open vectors in %s", vector_dir);
      $fatal(1, "cannot open vectors in %s", vector_dir);
    end

    // Reset, high at time 0 to give a falling edge
    rst_n = 1'b1;
    advance = 1'b0;
    window = '0;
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
          "%h %h %h %h %h %h %h %h\n",
          reset_flag,
          advance_flag,
          valid_flag,
          first_flag,
          last_flag,
          window_next,
          x_next,
          y_next
      );
      if (fields <= 0) begin
        break;
      end
      if (fields != 8) begin
        errors++;
        $error("stimulus line %0d has %0d fields", cycles + 1, fields);
        break;
      end
      @(negedge clk);
      cycles++;

      rst_n = !reset_flag[0];
      advance = advance_flag[0];
      window = window_settings_t'(window_next);
      info_in.valid = valid_flag[0];
      info_in.first = first_flag[0];
      info_in.last = last_flag[0];
      x_in = full_row_t'(x_next);
      y_in = full_row_t'(y_next);

      if (!rst_n) begin
        for (int stage = 0; stage < Latency; stage++) begin
          info_model[stage] = '0;
        end
        continue;
      end

      // Sideband, which also checks the latency
      if (info_out !== info_model[Latency-1]) begin
        errors++;
        if (errors <= ErrorLimit) begin
          $error("cycle %0d: sideband %b, expected %b", cycles, info_out, info_model[Latency-1]);
        end
      end

      // Beat taken by the next stage in this cycle
      if (advance && info_out.valid) begin
        fields = $fscanf(
            expected_file,
            "%h %h %h %h %h %h\n",
            error_x_expected,
            error_y_expected,
            out_x_expected,
            out_y_expected,
            theta_diff_expected,
            omega_expected
        );
        if (fields != 6) begin
          errors++;
          $error("cycle %0d: beat without an expected value", cycles);
        end else begin
          checked++;
          if (error_x !== error_x_expected || error_y !== error_y_expected) begin
            errors++;
            if (errors <= ErrorLimit) begin
              $error("beat %0d: errors X %h Y %h, expected X %h Y %h", checked, error_x, error_y,
                     error_x_expected, error_y_expected);
            end
          end
          if (out_x !== out_x_expected || out_y !== out_y_expected) begin
            errors++;
            if (errors <= ErrorLimit) begin
              $error("beat %0d: outputs X %h Y %h, expected X %h Y %h", checked, out_x, out_y,
                     out_x_expected, out_y_expected);
            end
          end
          if (theta_diff !== theta_diff_expected || omega !== omega_expected) begin
            errors++;
            if (errors <= ErrorLimit) begin
              $error("beat %0d: delta %h omega %h, expected delta %h omega %h", checked,
                     theta_diff, omega, theta_diff_expected, omega_expected);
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

    // No expected beat left over
    fields = $fscanf(
        expected_file,
        "%h %h %h %h %h %h\n",
        error_x_expected,
        error_y_expected,
        out_x_expected,
        out_y_expected,
        theta_diff_expected,
        omega_expected
    );
    if (fields == 6) begin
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
      $display("TEST PASSED tb_cpr_eq_error: %0d lanes, %0d cycles, %0d beats checked", Cfg.lanes,
               cycles, checked);
    end else begin
      $display("TEST FAILED tb_cpr_eq_error: %0d errors, %0d beats checked", errors, checked);
      $fatal(1, "tb_cpr_eq_error failed");
    end
    $finish;
  end

endmodule
