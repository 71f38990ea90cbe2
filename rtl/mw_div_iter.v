module mw_div_iter #(
    parameter NUM_W = 64,
    parameter DEN_W = 32
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             start,
    input  wire [NUM_W-1:0] numer,
    input  wire [DEN_W-1:0] denom,
    output wire             busy,
    output wire             done,
    output wire [NUM_W-1:0] quot,
    output wire [DEN_W-1:0] rem
);

  localparam COUNT_W = $clog2(NUM_W + 1);
  localparam LO_W = DEN_W / 2;

  reg busy_reg;
  reg done_reg;
  reg [COUNT_W-1:0] count_reg;
  reg [NUM_W-1:0] shift_reg;
  reg [DEN_W-1:0] rem_reg;
  reg [DEN_W-1:0] denom_reg;

  // one restoring step, the subtraction split in two halves with the upper one formed for
  // either borrow, so the carry chain is about half the divisor wide
  wire [DEN_W:0] partial = {rem_reg, shift_reg[NUM_W-1]};
  wire [LO_W:0] diff_lo = {1'b0, partial[LO_W-1:0]} - {1'b0, denom_reg[LO_W-1:0]};
  wire [DEN_W-LO_W+1:0] diff_hi = {1'b0, partial[DEN_W:LO_W]} - {2'b00, denom_reg[DEN_W-1:LO_W]};
  wire [ DEN_W-LO_W+1:0] diff_hi_borrow = {1'b0, partial[DEN_W:LO_W]} -
      {2'b00, denom_reg[DEN_W-1:LO_W]} - {{(DEN_W - LO_W + 1) {1'b0}}, 1'b1};
  wire [DEN_W-LO_W+1:0] diff_top = diff_lo[LO_W] ? diff_hi_borrow : diff_hi;
  wire [DEN_W+1:0] diff = {diff_top, diff_lo[LO_W-1:0]};
  wire fits = ~diff[DEN_W+1];

  // a zero divisor always fits, so the quotient fills with ones and the numerator shifts into rem
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg  <= 1'b0;
      done_reg  <= 1'b0;
      count_reg <= {COUNT_W{1'b0}};
      shift_reg <= {NUM_W{1'b0}};
      rem_reg   <= {DEN_W{1'b0}};
      denom_reg <= {DEN_W{1'b0}};
    end else if (start) begin
      busy_reg  <= 1'b1;
      done_reg  <= 1'b0;
      count_reg <= NUM_W[COUNT_W-1:0];
      shift_reg <= numer;
      rem_reg   <= {DEN_W{1'b0}};
      denom_reg <= denom;
    end else if (busy_reg) begin
      shift_reg <= {shift_reg[NUM_W-2:0], fits};
      rem_reg   <= fits ? diff[DEN_W-1:0] : partial[DEN_W-1:0];
      count_reg <= count_reg - 1'b1;
      if (count_reg == {{(COUNT_W - 1) {1'b0}}, 1'b1}) begin
        busy_reg <= 1'b0;
        done_reg <= 1'b1;
      end
    end else begin
      done_reg <= 1'b0;
    end
  end

  assign busy = busy_reg;
  assign done = done_reg;
  assign quot = shift_reg;
  assign rem  = rem_reg;

endmodule
