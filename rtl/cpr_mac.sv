// Fused multiply-add with a rounded coefficient product, sum = addend + rnd(value * coef, CoefWidth)
module cpr_mac #(
    parameter int unsigned ValueWidth  = 24,
    parameter int unsigned AddendWidth = 21,
    parameter int unsigned SumWidth    = 25
) (
    input  logic signed    [ ValueWidth-1:0] value_i,
    input  cpr_pkg::coef_t                   coef_i,
    input  logic signed    [AddendWidth-1:0] addend_i,
    output logic signed    [   SumWidth-1:0] sum_o
);

  localparam int unsigned CoefWidth = cpr_pkg::CoefWidth;
  localparam int unsigned ProductWidth = ValueWidth + CoefWidth + 1;
  localparam logic signed [ProductWidth-1:0] Half = ProductWidth'(1) <<< (CoefWidth - 1);

  logic signed [ProductWidth-1:0] product;
  // The rounded product is never wider than the sum in use, so its top bits go unread
  // verilator lint_off UNUSEDSIGNAL
  logic signed [ProductWidth-1:0] rounded;
  // verilator lint_on UNUSEDSIGNAL

  // The rounding constant and the addend both join the partial-product tree in synthesis
  assign product = value_i * $signed({1'b0, coef_i});
  assign rounded = (product + Half) >>> CoefWidth;
  assign sum_o   = SumWidth'(addend_i) + SumWidth'(rounded);

endmodule
