// Cosine and sine of a turn index from the quarter-wave table
module cpr_sincos
  import cpr_pkg::*;
(
    input  logic        [TrigIndexWidth-1:0] index_i,
    output logic signed [     TrigWidth-1:0] cos_o,
    output logic signed [     TrigWidth-1:0] sin_o
);

  localparam int unsigned QuarterWidth = TrigIndexWidth - 2;

  logic [1:0] quadrant;
  logic [QuarterWidth:0] offset;
  logic [QuarterWidth:0] complement;
  logic [TrigWidth-2:0] near_value;
  logic [TrigWidth-2:0] far_value;
  logic signed [TrigWidth-1:0] near_signed;
  logic signed [TrigWidth-1:0] far_signed;

  assign quadrant = index_i[TrigIndexWidth-1-:2];
  assign offset = {1'b0, index_i[QuarterWidth-1:0]};
  assign complement = (1 << QuarterWidth) - offset;

  cpr_cos_table u_near (
      .index_i(offset),
      .value_o(near_value)
  );

  cpr_cos_table u_far (
      .index_i(complement),
      .value_o(far_value)
  );

  assign near_signed = signed'({1'b0, near_value});
  assign far_signed  = signed'({1'b0, far_value});

  // Quadrant symmetry
  always_comb begin
    unique case (quadrant)
      2'd0: begin
        cos_o = near_signed;
        sin_o = far_signed;
      end
      2'd1: begin
        cos_o = -far_signed;
        sin_o = near_signed;
      end
      2'd2: begin
        cos_o = -near_signed;
        sin_o = -far_signed;
      end
      default: begin
        cos_o = far_signed;
        sin_o = -near_signed;
      end
    endcase
  end

endmodule
