// Unit testbench of cpr_cd_output, both builds side by side
module tb_cpr_cd_output;

  logic done_full;
  logic done_layout;
  int unsigned errors_full;
  int unsigned errors_layout;

  bench_cpr_cd_output #(
      .CFG   (cpr_cd_pkg::CPR_CD_CFG_DEFAULT),
      .beat_t(cpr_cd_beat_pkg::beat_t),
      .Build ("full")
  ) u_full (
      .done_o  (done_full),
      .errors_o(errors_full)
  );

  bench_cpr_cd_output #(
      .CFG   (cpr_cd_pkg::CPR_CD_CFG_LAYOUT),
      .beat_t(cpr_cd_beat_pkg::beat_layout_t),
      .Build ("layout")
  ) u_layout (
      .done_o  (done_layout),
      .errors_o(errors_layout)
  );

  initial begin
    wait (done_full === 1'b1 && done_layout === 1'b1);
    if (errors_full == 0 && errors_layout == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("%0d errors in the full build, %0d in the layout build", errors_full, errors_layout);
    end
    $finish;
  end

endmodule
