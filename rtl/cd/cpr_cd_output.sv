// The output unit rounds the kept inverse outputs by 3 bits, saturates them to 8 and counts the saturated
// components of the slot, all in one registered stage. The beat then goes to the two-entry output buffer at
// the next advancing edge, and the count goes to the registers at that same edge. We take the full_next flag
// of the buffer as the stall request, which keeps an entry free for the beat that is already on its way.
module cpr_cd_output #(
    parameter cpr_cd_pkg::cpr_cd_cfg_t CFG = cpr_cd_pkg::CPR_CD_CFG_DEFAULT,
    parameter type beat_t = cpr_cd_beat_pkg::beat_t
) (
    input logic clk_i,
    input logic rst_ni,
    input logic advance_i,
    input cpr_cd_pkg::info_t info_i,
    input logic [CFG.samples-1:0][2*cpr_cd_pkg::fft_out_width(CFG.points, 1'b1)-1:0] time_x_i,
    input logic [CFG.samples-1:0][2*cpr_cd_pkg::fft_out_width(CFG.points, 1'b1)-1:0] time_y_i,
    output logic out_valid_o,
    input logic out_ready_i,
    output beat_t out_beat_o,
    output logic stall_request_o,
    output logic saturated_valid_o,
    output logic [$clog2(4*CFG.samples+1)-1:0] saturated_count_o
);

  import cpr_cd_pkg::*;

  localparam int unsigned Samples = CFG.samples;
  localparam int unsigned TimeWidth = fft_out_width(CFG.points, 1'b1);
  localparam int unsigned PaddedWidth = TimeWidth + 1;
  localparam int unsigned RoundedWidth = PaddedWidth - OutputShift;
  localparam int unsigned SampleCountWidth = 3;  // 0 to 4 saturated components a sample
  localparam int unsigned SatCountWidth = $clog2(4 * Samples + 1);
  localparam int unsigned Leaves = 2 ** $clog2(Samples);
  localparam int signed SampleMax = 2 ** (SampleWidth - 1) - 1;
  localparam int signed SampleMin = -(2 ** (SampleWidth - 1));

  typedef logic signed [TimeWidth-1:0] time_part_t;
  typedef logic signed [PaddedWidth-1:0] padded_t;
  typedef logic signed [RoundedWidth-1:0] rounded_t;
  typedef logic [SatCountWidth-1:0] sat_count_t;
  typedef struct packed {
    time_part_t re;
    time_part_t im;
  } cplx_time_t;
  typedef struct packed {
    cpr_pkg::sample_t value;
    logic saturated;
  } limited_t;

  // o = sat(round_3(v), 8)
  function automatic limited_t limit(time_part_t value);
    padded_t  sum;
    rounded_t rounded;
    sum = padded_t'(value) + padded_t'(1 << (OutputShift - 1));
    rounded = rounded_t'(sum >>> OutputShift);
    if (rounded > rounded_t'(SampleMax)) begin
      return '{value: cpr_pkg::sample_t'(SampleMax), saturated: 1'b1};
    end else if (rounded < rounded_t'(SampleMin)) begin
      return '{value: cpr_pkg::sample_t'(SampleMin), saturated: 1'b1};
    end
    return '{value: cpr_pkg::sample_t'(rounded), saturated: 1'b0};
  endfunction

  logic valid_q;
  beat_t beat_d;
  beat_t beat_q;
  logic [Samples-1:0][SampleCountWidth-1:0] sample_count;
  sat_count_t count_tree[2*Leaves-1];
  sat_count_t count_q;
  logic push;
  logic push_ready;

  // The tag only matters up to the spectral multiply
  logic unused_apply;
  assign unused_apply = info_i.apply;

  // Stage 1: rounding and saturation
  always_comb begin
    for (int unsigned j = 0; j < Samples; j++) begin
      limited_t   x_re;
      limited_t   x_im;
      limited_t   y_re;
      limited_t   y_im;
      cplx_time_t x_time;
      cplx_time_t y_time;
      x_time = time_x_i[j];
      y_time = time_y_i[j];
      x_re = limit(x_time.re);
      x_im = limit(x_time.im);
      y_re = limit(y_time.re);
      y_im = limit(y_time.im);
      beat_d.x[j] = '{re: x_re.value, im: x_im.value};
      beat_d.y[j] = '{re: y_re.value, im: y_im.value};
      sample_count[j] = SampleCountWidth'(x_re.saturated) + SampleCountWidth'(x_im.saturated) +
          SampleCountWidth'(y_re.saturated) + SampleCountWidth'(y_im.saturated);
    end
  end

  // Saturation count as a balanced adder tree, node i summing nodes 2i + 1 and 2i + 2, with the samples at
  // the leaves. A running sum would leave synthesis a chain of Samples adders.
  always_comb begin
    for (int unsigned leaf = 0; leaf < Leaves; leaf++) begin
      count_tree[Leaves-1+leaf] = (leaf < Samples) ? sat_count_t'(sample_count[leaf]) : '0;
    end
    for (int node = int'(Leaves) - 2; node >= 0; node--) begin
      count_tree[node] = count_tree[2*node+1] + count_tree[2*node+2];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      count_q <= '0;
    end else if (advance_i) begin
      valid_q <= info_i.valid;
      count_q <= info_i.valid ? count_tree[0] : '0;
    end
  end

  cpr_pipe #(
      .Depth (1),
      .data_t(beat_t)
  ) u_beat (
      .clk_i(clk_i),
      .advance_i(advance_i),
      .data_i(beat_d),
      .data_o(beat_q)
  );

  // Stage 2: output buffer
  assign push = advance_i && valid_q;

  cpr_skid #(
      .entry_t(beat_t)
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

  // Monitor
  assign saturated_valid_o = push;
  assign saturated_count_o = count_q;

  // Configuration
  if (4 * Samples >= 2 ** SatCountWidth) begin : g_count_width_check
    $error("cpr_cd_output: the count word cannot hold 4M");
  end

  // Assertions
`ifndef SYNTHESIS
  // The disable terms read the reset as a plain signal, which Verilator takes for a synchronous use
  // verilator lint_off SYNCASYNCNET
  // No disable, because this checks reset itself. It starts at the edge after one in reset, because a
  // two-state simulation that starts the synchronizer low gives the flip-flops behind it no reset edge.
  a_no_output_in_reset :
  assert property (@(posedge clk_i) !rst_ni |=> !out_valid_o && !saturated_valid_o);

  a_push_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> push_ready);
  a_stall_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !push_ready |-> !advance_i);
  a_valid_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) advance_i |=> valid_q == $past(
      info_i.valid
  ));
  a_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !advance_i |=> $stable(
      valid_q
  ) && $stable(
      count_q
  ));
  a_count_within_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= sat_count_t'(4 * Samples));
  a_output_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_beat_o
  ));
  a_pushed_beat_shown :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push && !out_valid_o |=> out_valid_o && out_beat_o == $past(
      beat_q
  ));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
