module mw_timebase_mul #(
    parameter A_W = 32,
    parameter B_W = 51,
    parameter B_SIGNED = 0,
    parameter CNT_W = 7
) (
    input wire clk,
    input wire rst_n,

    input wire           start,
    input wire [A_W-1:0] a,
    input wire [B_W-1:0] b,

    output wire [A_W+B_W:0] product
);

  // a is signed; b is taken one bit a clock, lsb first, so each clock adds a
  // single A_W-bit operand and the carry chain stays within the multiplicand
  reg  [    A_W:0] acc_reg;
  reg  [  B_W-1:0] low_reg;
  reg  [CNT_W-1:0] count_reg;
  reg              busy_reg;

  wire [  A_W+1:0] a_ext = {{2{a[A_W-1]}}, a};
  wire [  A_W+1:0] acc_ext = {acc_reg[A_W], acc_reg};
  wire             last = (count_reg == B_W - 1);
  wire             negate = (B_SIGNED != 0) && last;
  wire [  A_W+1:0] addend = low_reg[0] ? (negate ? ~a_ext : a_ext) : {(A_W + 2) {1'b0}};
  wire             carry_in = low_reg[0] && negate;
  wire [  A_W+1:0] sum = acc_ext + addend + {{(A_W + 1) {1'b0}}, carry_in};

  always @(posedge clk) begin
    if (!rst_n) begin
      acc_reg   <= {(A_W + 1) {1'b0}};
      low_reg   <= {B_W{1'b0}};
      count_reg <= {CNT_W{1'b0}};
      busy_reg  <= 1'b0;
    end else begin
      if (start) begin
        acc_reg   <= {(A_W + 1) {1'b0}};
        low_reg   <= b;
        count_reg <= {CNT_W{1'b0}};
        busy_reg  <= 1'b1;
      end else if (busy_reg) begin
        acc_reg   <= sum[A_W+1:1];
        low_reg   <= {sum[0], low_reg[B_W-1:1]};
        count_reg <= count_reg + 1'b1;
        if (last) begin
          busy_reg <= 1'b0;
        end
      end
    end
  end

  assign product = {acc_reg, low_reg};

endmodule
