module RM_IHPSG13_1P_1024x64_c2_bm_bist (
    input  wire        A_CLK,
    input  wire        A_MEN,
    input  wire        A_WEN,
    input  wire        A_REN,
    input  wire [ 9:0] A_ADDR,
    input  wire [63:0] A_DIN,
    input  wire        A_DLY,
    output wire [63:0] A_DOUT,
    input  wire [63:0] A_BM,
    input  wire        A_BIST_CLK,
    input  wire        A_BIST_EN,
    input  wire        A_BIST_MEN,
    input  wire        A_BIST_WEN,
    input  wire        A_BIST_REN,
    input  wire [ 9:0] A_BIST_ADDR,
    input  wire [63:0] A_BIST_DIN,
    input  wire [63:0] A_BIST_BM
);

  localparam WIDTH = 64;
  localparam WORDS = 1024;

  reg  [WIDTH-1:0] mem                                         [0:WORDS-1];
  reg  [WIDTH-1:0] dout_reg;

  // port select
  wire             clock = A_BIST_EN ? A_BIST_CLK : A_CLK;
  wire             men = A_BIST_EN ? A_BIST_MEN : A_MEN;
  wire             wen = A_BIST_EN ? A_BIST_WEN : A_WEN;
  wire             ren = A_BIST_EN ? A_BIST_REN : A_REN;
  wire [      9:0] addr = A_BIST_EN ? A_BIST_ADDR : A_ADDR;
  wire [WIDTH-1:0] din = A_BIST_EN ? A_BIST_DIN : A_DIN;
  wire [WIDTH-1:0] mask = A_BIST_EN ? A_BIST_BM : A_BM;
  wire [WIDTH-1:0] merged = (mem[addr] & ~mask) | (din & mask);

  // read, write and write-through
  always @(posedge clock) begin
    if (A_DLY !== 1'b1) begin
      dout_reg <= {WIDTH{1'bx}};
    end else if (men && wen) begin
      mem[addr] <= merged;
      if (ren) dout_reg <= merged;
    end else if (men && ren) begin
      dout_reg <= mem[addr];
    end
  end

  assign A_DOUT = dout_reg;

endmodule
