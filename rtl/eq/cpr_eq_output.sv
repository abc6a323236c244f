// The output unit rounds the full-precision FIR outputs to the output LSB, saturates them and places the
// finished beat in a two-entry buffer. We request a stall when the buffer will be full at the end of the
// cycle, which keeps the stalled pipeline from offering a beat that the buffer cannot take.
module cpr_eq_output #(
    parameter cpr_eq_pkg::cpr_eq_cfg_t CFG = cpr_eq_pkg::CPR_EQ_CFG_DEFAULT,
    parameter type out_beat_t = cpr_eq_beat_pkg::out_beat_t
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   advance_i,
    input  cpr_eq_pkg::info_t                      info_i,
    input  cpr_eq_pkg::cplx_full_t [CFG.lanes-1:0] x_i,
    input  cpr_eq_pkg::cplx_full_t [CFG.lanes-1:0] y_i,
    output logic                                   out_valid_o,
    input  logic                                   out_ready_i,
    output out_beat_t                              out_beat_o,
    output logic                                   stall_request_o
);

  import cpr_eq_pkg::*;

  localparam int unsigned Lanes = CFG.lanes;
  localparam int unsigned RoundShift = TapFrac;
  localparam int unsigned PaddedWidth = FullWidth + 1;
  localparam int unsigned RoundedWidth = PaddedWidth - RoundShift;
  localparam int signed SampleMax = 2 ** (SampleWidth - 1) - 1;
  localparam int signed SampleMin = -(2 ** (SampleWidth - 1));

  typedef logic signed [PaddedWidth-1:0] padded_t;
  typedef logic signed [RoundedWidth-1:0] rounded_t;

  // o = sat(rnd(v, 10), 8)
  function automatic cpr_pkg::sample_t limit(full_t value);
    padded_t  sum;
    rounded_t rounded;
    sum = padded_t'(value) + padded_t'(1 << (RoundShift - 1));
    rounded = rounded_t'(sum >>> RoundShift);
    if (rounded > rounded_t'(SampleMax)) begin
      return cpr_pkg::sample_t'(SampleMax);
    end else if (rounded < rounded_t'(SampleMin)) begin
      return cpr_pkg::sample_t'(SampleMin);
    end
    return cpr_pkg::sample_t'(rounded);
  endfunction

  logic valid_q;
  out_beat_t beat_d;
  out_beat_t beat_q;
  logic push;
  logic push_ready;

  // First and last serve the adaptation path only
  logic unused_info;
  assign unused_info = ^{info_i.first, info_i.last};

  // Beat control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else if (advance_i) begin
      valid_q <= info_i.valid;
    end
  end

  // Stage 1: rounding and saturation
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      beat_d.x[lane].re = limit(x_i[lane].re);
      beat_d.x[lane].im = limit(x_i[lane].im);
      beat_d.y[lane].re = limit(y_i[lane].re);
      beat_d.y[lane].im = limit(y_i[lane].im);
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      beat_q <= beat_d;
    end
  end

  // Stage 2: output buffer
  assign push = advance_i && valid_q;

  cpr_skid #(
      .entry_t(out_beat_t)
  ) u_skid (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(push),
      .in_ready_o(push_ready),
      .in_entry_i(beat_q),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_entry_o(out_beat_o),
      .full_next_o(stall_request_o)
  );

  // Assertions
`ifndef SYNTHESIS
  // The disable terms read the reset as a plain signal, which Verilator takes for a synchronous use
  // verilator lint_off SYNCASYNCNET
  a_push_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> push_ready);
  a_stall_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !push_ready |-> !advance_i);
  a_valid_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) advance_i |=> valid_q == $past(
      info_i.valid
  ));
  a_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !advance_i |=> $stable(valid_q));
  a_pushed_beat_shown :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push && !out_valid_o |=> out_valid_o && out_beat_o == $past(
      beat_q
  ));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
