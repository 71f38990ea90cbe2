module mw_loop_mul #(
    parameter A_W = 22,
    parameter B_W = 18
) (
    input  wire                      clk,
    input  wire signed [    A_W-1:0] a,
    input  wire signed [    B_W-1:0] b,
    output wire signed [A_W+B_W-1:0] product
);

  reg signed [    A_W-1:0] a_reg;
  reg signed [    B_W-1:0] b_reg;
  reg signed [A_W+B_W-1:0] product_reg;

  // operand and product registers around the one multiplier stage
  always @(posedge clk) begin
    a_reg       <= a;
    b_reg       <= b;
    product_reg <= a_reg * b_reg;
  end

  assign product = product_reg;

endmodule
