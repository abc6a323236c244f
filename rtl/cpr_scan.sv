// This Brent-Kung prefix scan weights each term by a power of beta and runs one level per pipeline stage.
// Level s of the up-sweep adds the weighted value 2^s lanes below into every 2^(s+1)-th lane, and the
// down-sweep then fills in the lanes between, so lane k ends with sum_i beta^i x[k-i]. Stages past the
// last level only delay the result, which lets scans of different length finish together.
module cpr_scan #(
    parameter int unsigned Lanes  = 48,
    parameter int unsigned Width  = 21,
    parameter int unsigned Stages = 10,
    parameter int unsigned Powers = 5
) (
    input  logic                                    clk_i,
    input  logic                                    advance_i,
    // verilator lint_off UNUSEDSIGNAL
    input  cpr_pkg::coef_t [Stages-1:0][Powers-1:0] power_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic           [ Lanes-1:0][ Width-1:0] value_i,
    output logic           [ Lanes-1:0][ Width-1:0] value_o
);

  function automatic int unsigned floor_log2(int unsigned value);
    int unsigned result = 0;
    while ((2 ** (result + 1)) <= value) result++;
    return result;
  endfunction

  localparam int unsigned UpLevels = floor_log2(Lanes);
  localparam int unsigned Levels = 2 * UpLevels;

  // Level l works at distance 2^shift(l)
  function automatic int unsigned level_shift(int unsigned level);
    return (level < UpLevels) ? level : (2 * UpLevels - 1 - level);
  endfunction

  function automatic bit level_writes(int unsigned level, int unsigned lane);
    int unsigned span = 2 ** level_shift(level);
    if (level < UpLevels) begin
      return ((lane + 1) % (2 * span)) == 0;
    end
    return (lane + 1 >= 3 * span) && (((lane + 1 - span) % (2 * span)) == 0);
  endfunction

  typedef logic [Lanes-1:0][Width-1:0] row_t;

  row_t stage_q[1:Stages];

  for (genvar level = 0; level < Stages; level++) begin : g_level
    row_t source;
    row_t next;

    if (level == 0) begin : g_input
      assign source = value_i;
    end else begin : g_register
      assign source = stage_q[level];
    end

    for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
      if (level < Levels && level_writes(level, lane)) begin : g_mac
        localparam int unsigned Span = 2 ** level_shift(level);

        cpr_mac #(
            .ValueWidth (Width),
            .AddendWidth(Width),
            .SumWidth   (Width)
        ) u_mac (
            .value_i (source[lane-Span]),
            .coef_i  (power_i[level][level_shift(level)]),
            .addend_i(source[lane]),
            .sum_o   (next[lane])
        );
      end else begin : g_pass
        assign next[lane] = source[lane];
      end
    end

    always_ff @(posedge clk_i) begin
      if (advance_i) begin
        stage_q[level+1] <= next;
      end
    end
  end

  assign value_o = stage_q[Stages];

  // Assertions
`ifndef SYNTHESIS
  if (Levels > Stages || UpLevels > Powers) begin : g_size_error
    $error("cpr_scan needs %0d stages and %0d powers", Levels, UpLevels);
  end
`endif

endmodule
