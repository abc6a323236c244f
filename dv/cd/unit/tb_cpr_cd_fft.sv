// Unit testbench of cpr_cd_fft against vectors from fft_vectors.py, all four configurations side by side
module tb_cpr_cd_fft;

  localparam int unsigned Configs = 4;

  // High at time 0, so that the harnesses reset at the first falling edge
  logic clk = 1'b1;
  logic [Configs-1:0] done;
  int unsigned errors[Configs];
  int unsigned checked[Configs];

  always #1.389 clk = ~clk;

  // Full build, forward and inverse pruned to the kept bins
  cpr_cd_tb_fft_harness #(
      .Points (128),
      .Kept   (128),
      .Inverse(1'b0),
      .Latency(6),
      .Name   ("fft128_forward")
  ) u_fft128_forward (
      .clk_i(clk),
      .done_o(done[0]),
      .errors_o(errors[0]),
      .checked_o(checked[0])
  );

  cpr_cd_tb_fft_harness #(
      .Points (128),
      .Kept   (96),
      .Inverse(1'b1),
      .Latency(6),
      .Name   ("fft128_inverse")
  ) u_fft128_inverse (
      .clk_i(clk),
      .done_o(done[1]),
      .errors_o(errors[1]),
      .checked_o(checked[1])
  );

  // Layout build
  cpr_cd_tb_fft_harness #(
      .Points (32),
      .Kept   (32),
      .Inverse(1'b0),
      .Latency(4),
      .Name   ("fft32_forward")
  ) u_fft32_forward (
      .clk_i(clk),
      .done_o(done[2]),
      .errors_o(errors[2]),
      .checked_o(checked[2])
  );

  cpr_cd_tb_fft_harness #(
      .Points (32),
      .Kept   (24),
      .Inverse(1'b1),
      .Latency(4),
      .Name   ("fft32_inverse")
  ) u_fft32_inverse (
      .clk_i(clk),
      .done_o(done[3]),
      .errors_o(errors[3]),
      .checked_o(checked[3])
  );

  initial begin
    int unsigned total_errors;
    logic all_checked;

    wait (done === '1);
    total_errors = 0;
    all_checked  = 1'b1;
    for (int i = 0; i < Configs; i++) begin
      total_errors += errors[i];
      if (checked[i] == 0) all_checked = 1'b0;
    end
    if (total_errors == 0 && all_checked) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("%0d errors", total_errors);
    end
    $finish;
  end

endmodule
