// Gate-level check that the control outputs of the layout build are known after reset. The ports are
// plain vectors so that the monitor binds to the RTL and to a netlist alike.
module cpr_cd_gls_monitor #(
    parameter int unsigned BeatWidth    = $bits(cpr_cd_beat_pkg::beat_layout_t),
    parameter int unsigned ApbReqWidth  = $bits(cpr_cd_beat_pkg::apb_req_t),
    parameter int unsigned ApbRespWidth = $bits(cpr_cd_beat_pkg::apb_resp_t)
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    in_ready_i,
    input logic                    out_valid_i,
    input logic [   BeatWidth-1:0] out_beat_i,
    input logic [ ApbReqWidth-1:0] apb_req_i,
    input logic [ApbRespWidth-1:0] apb_resp_i
);

  localparam int unsigned Samples = cpr_cd_pkg::CPR_CD_CFG_LAYOUT.samples;

  cpr_cd_beat_pkg::beat_layout_t out_beat;
  cpr_cd_beat_pkg::apb_req_t     apb_req;
  cpr_cd_beat_pkg::apb_resp_t    apb_resp;
  assign out_beat = out_beat_i;
  assign apb_req  = apb_req_i;
  assign apb_resp = apb_resp_i;

  // The testbench may raise the reset for its first time step, so checks start after the first assertion
  logic reset_seen = 1'b0;
  always @(rst_ni) if (rst_ni === 1'b0) reset_seen = 1'b1;

  logic active;
  assign active = reset_seen && rst_ni === 1'b1;

  // Tallies for the closing line
  longint cycles_checked = 0;
  longint valid_cycles = 0;
  longint accesses_checked = 0;
  int unsigned failures = 0;

  function automatic string unknown_samples();
    string text;
    text = "";
    for (int index = 0; index < Samples; index++) begin
      if ($isunknown(out_beat.x[index])) text = {text, $sformatf(" x%0d", index)};
      if ($isunknown(out_beat.y[index])) text = {text, $sformatf(" y%0d", index)};
    end
    return text;
  endfunction

  task automatic fail(input string what);
    string case_dir;
    failures++;
    if (!$value$plusargs("case_dir=%s", case_dir)) case_dir = "unknown";
    $error("gls monitor: %s at %0t", what, $time);
    $display("TEST FAILED %s (gls monitor: %s)", case_dir, what);
    $fatal(1);
  endtask

  always @(posedge clk_i) begin
    if (active) begin
      cycles_checked++;
      if ($isunknown({in_ready_i, out_valid_i, apb_resp.pready})) begin
        fail($sformatf(
             "in_ready_o %b, out_valid_o %b, PREADY %b after reset",
             in_ready_i,
             out_valid_i,
             apb_resp.pready
             ));
      end
      if (out_valid_i === 1'b1) begin
        valid_cycles++;
        if ($isunknown(out_beat))
          fail({"out_beat_o unknown while valid in samples", unknown_samples()});
      end
      if (apb_req.psel === 1'b1 && apb_req.penable === 1'b1 && apb_resp.pready === 1'b1) begin
        accesses_checked++;
        if ($isunknown(apb_resp.pslverr)) fail("PSLVERR unknown at the end of an access");
        if (apb_req.pwrite === 1'b0 && apb_resp.pslverr === 1'b0 && $isunknown(
                apb_resp.prdata
            )) begin
          fail("PRDATA unknown at the end of a read");
        end
      end
    end
  end

  final begin
    $display(
        "gls monitor: %0d cycles, %0d with a valid beat and %0d register accesses checked, %0d failures",
        cycles_checked, valid_cycles, accesses_checked, failures);
  end

endmodule

bind cpr_cd_top_layout cpr_cd_gls_monitor u_gls_monitor (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_ready_i (in_ready_o),
    .out_valid_i(out_valid_o),
    .out_beat_i (out_beat_o),
    .apb_req_i  (apb_req_i),
    .apb_resp_i (apb_resp_o)
);
