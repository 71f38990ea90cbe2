module mw_sram_2p_model #(
    parameter WIDTH = 32,
    parameter ADDR_WIDTH = 9
) (
    input  wire                  A_CLK,
    input  wire                  A_MEN,
    input  wire                  A_WEN,
    input  wire                  A_REN,
    input  wire [ADDR_WIDTH-1:0] A_ADDR,
    input  wire [     WIDTH-1:0] A_DIN,
    input  wire                  A_DLY,
    output wire [     WIDTH-1:0] A_DOUT,
    input  wire [     WIDTH-1:0] A_BM,
    input  wire                  A_BIST_CLK,
    input  wire                  A_BIST_EN,
    input  wire                  A_BIST_MEN,
    input  wire                  A_BIST_WEN,
    input  wire                  A_BIST_REN,
    input  wire [ADDR_WIDTH-1:0] A_BIST_ADDR,
    input  wire [     WIDTH-1:0] A_BIST_DIN,
    input  wire [     WIDTH-1:0] A_BIST_BM,
    input  wire                  B_CLK,
    input  wire                  B_MEN,
    input  wire                  B_WEN,
    input  wire                  B_REN,
    input  wire [ADDR_WIDTH-1:0] B_ADDR,
    input  wire [     WIDTH-1:0] B_DIN,
    input  wire                  B_DLY,
    output wire [     WIDTH-1:0] B_DOUT,
    input  wire [     WIDTH-1:0] B_BM,
    input  wire                  B_BIST_CLK,
    input  wire                  B_BIST_EN,
    input  wire                  B_BIST_MEN,
    input  wire                  B_BIST_WEN,
    input  wire                  B_BIST_REN,
    input  wire [ADDR_WIDTH-1:0] B_BIST_ADDR,
    input  wire [     WIDTH-1:0] B_BIST_DIN,
    input  wire [     WIDTH-1:0] B_BIST_BM
);

  localparam WORDS = 1 << ADDR_WIDTH;

  reg  [     WIDTH-1:0] mem                                                       [0:WORDS-1];
  reg  [     WIDTH-1:0] dout_a_reg;
  reg  [     WIDTH-1:0] dout_b_reg;

  // port a select
  wire                  clock_a = A_BIST_EN ? A_BIST_CLK : A_CLK;
  wire                  enable_a = A_BIST_EN ? A_BIST_MEN : A_MEN;
  wire                  write_a = enable_a && (A_BIST_EN ? A_BIST_WEN : A_WEN);
  wire                  read_a = enable_a && (A_BIST_EN ? A_BIST_REN : A_REN);
  wire [ADDR_WIDTH-1:0] address_a = A_BIST_EN ? A_BIST_ADDR : A_ADDR;
  wire [     WIDTH-1:0] data_a = A_BIST_EN ? A_BIST_DIN : A_DIN;
  wire [     WIDTH-1:0] mask_a = A_BIST_EN ? A_BIST_BM : A_BM;
  wire [     WIDTH-1:0] merged_a = (mem[address_a] & ~mask_a) | (data_a & mask_a);

  // port b select
  wire                  clock_b = B_BIST_EN ? B_BIST_CLK : B_CLK;
  wire                  enable_b = B_BIST_EN ? B_BIST_MEN : B_MEN;
  wire                  write_b = enable_b && (B_BIST_EN ? B_BIST_WEN : B_WEN);
  wire                  read_b = enable_b && (B_BIST_EN ? B_BIST_REN : B_REN);
  wire [ADDR_WIDTH-1:0] address_b = B_BIST_EN ? B_BIST_ADDR : B_ADDR;
  wire [     WIDTH-1:0] data_b = B_BIST_EN ? B_BIST_DIN : B_DIN;
  wire [     WIDTH-1:0] mask_b = B_BIST_EN ? B_BIST_BM : B_BM;
  wire [     WIDTH-1:0] merged_b = (mem[address_b] & ~mask_b) | (data_b & mask_b);

  // The macro has no conflict handling. An access on one port while the other
  // port's clock is high and it writes the same word reads X, and two writes
  // to one word leave X, so a test cannot depend on either order.
  wire                  hit_a = clock_b && write_b && (address_b == address_a);
  wire                  hit_b = clock_a && write_a && (address_a == address_b);

  // port a
  always @(posedge clock_a) begin
    if (A_DLY !== 1'b1) begin
      dout_a_reg <= {WIDTH{1'bx}};
    end else begin
      if (write_a) mem[address_a] <= (hit_a && write_b) ? {WIDTH{1'bx}} : merged_a;
      if (read_a) dout_a_reg <= hit_a ? {WIDTH{1'bx}} : (write_a ? merged_a : mem[address_a]);
    end
  end

  // port b
  always @(posedge clock_b) begin
    if (B_DLY !== 1'b1) begin
      dout_b_reg <= {WIDTH{1'bx}};
    end else begin
      if (write_b && !hit_b) mem[address_b] <= merged_b;
      if (read_b) dout_b_reg <= hit_b ? {WIDTH{1'bx}} : (write_b ? merged_b : mem[address_b]);
    end
  end

  assign A_DOUT = dout_a_reg;
  assign B_DOUT = dout_b_reg;

endmodule
