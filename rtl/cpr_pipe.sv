// Enabled delay line for datapath words that carry no control state
module cpr_pipe #(
    parameter int unsigned Depth = 1,
    parameter type data_t = logic
) (
    input  logic  clk_i,
    input  logic  advance_i,
    input  data_t data_i,
    output data_t data_o
);

  if (Depth == 0) begin : g_wire
    assign data_o = data_i;
  end else begin : g_stages
    data_t stage_q[Depth];

    always_ff @(posedge clk_i) begin
      if (advance_i) begin
        stage_q[0] <= data_i;
        for (int i = 1; i < Depth; i++) begin
          stage_q[i] <= stage_q[i-1];
        end
      end
    end

    assign data_o = stage_q[Depth-1];
  end

endmodule
