module mw_sol_add #(
    parameter WIDTH = 32
) (
    input  wire [WIDTH-1:0] a,
    input  wire [WIDTH-1:0] b,
    input  wire             cin,
    output wire [WIDTH-1:0] sum,
    output wire             cout
);

  localparam LO_W = WIDTH / 2;
  localparam HI_W = WIDTH - LO_W;

  // carry select: the upper half is formed for either carry from the lower half
  wire [LO_W:0] sum_lo = {1'b0, a[LO_W-1:0]} + {1'b0, b[LO_W-1:0]} + {{LO_W{1'b0}}, cin};
  wire [HI_W:0] sum_hi = {1'b0, a[WIDTH-1:LO_W]} + {1'b0, b[WIDTH-1:LO_W]};
  // a + b + 1 written as a - ~b, so it is built beside the plain sum and not after it
  wire [HI_W:0] sum_hi_carry = {1'b0, a[WIDTH-1:LO_W]} - {1'b1, ~b[WIDTH-1:LO_W]};
  wire [HI_W:0] sum_top = sum_lo[LO_W] ? sum_hi_carry : sum_hi;

  assign sum  = {sum_top[HI_W-1:0], sum_lo[LO_W-1:0]};
  assign cout = sum_top[HI_W];

endmodule
