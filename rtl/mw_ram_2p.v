module mw_ram_2p #(
    parameter DEPTH = 512,
    parameter WIDTH = 32,
    parameter ADDR_WIDTH = 9
) (
    input  wire                  clk,
    input  wire                  wr_en,
    input  wire [ADDR_WIDTH-1:0] wr_addr,
    input  wire [     WIDTH-1:0] wr_data,
    input  wire                  rd_en,
    input  wire [ADDR_WIDTH-1:0] rd_addr,
    output wire [     WIDTH-1:0] rd_data
);

  localparam BITS = DEPTH * WIDTH;
  localparam FLOP_LIMIT = 4096;

  generate
    if (BITS <= FLOP_LIMIT) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      always @(posedge clk) begin
        if (wr_en) begin
          mem[wr_addr] <= wr_data;
        end
      end

      always @(posedge clk) begin
        if (rd_en) begin
          rd_data_reg <= mem[rd_addr];
        end
      end

      assign rd_data = rd_data_reg;
    end else if (WIDTH == 32 && ADDR_WIDTH == 9 && DEPTH <= 512) begin : g_512x32
      RM_IHPSG13_2P_512x32_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (wr_en),
          .A_WEN      (1'b1),
          .A_REN      (1'b0),
          .A_ADDR     (wr_addr),
          .A_DIN      (wr_data),
          .A_DLY      (1'b1),
          .A_DOUT     (),
          .A_BM       ({WIDTH{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({ADDR_WIDTH{1'b0}}),
          .A_BIST_DIN ({WIDTH{1'b0}}),
          .A_BIST_BM  ({WIDTH{1'b0}}),
          .B_CLK      (clk),
          .B_MEN      (rd_en),
          .B_WEN      (1'b0),
          .B_REN      (1'b1),
          .B_ADDR     (rd_addr),
          .B_DIN      ({WIDTH{1'b0}}),
          .B_DLY      (1'b1),
          .B_DOUT     (rd_data),
          .B_BM       ({WIDTH{1'b0}}),
          .B_BIST_CLK (1'b0),
          .B_BIST_EN  (1'b0),
          .B_BIST_MEN (1'b0),
          .B_BIST_WEN (1'b0),
          .B_BIST_REN (1'b0),
          .B_BIST_ADDR({ADDR_WIDTH{1'b0}}),
          .B_BIST_DIN ({WIDTH{1'b0}}),
          .B_BIST_BM  ({WIDTH{1'b0}})
      );
    end else if (WIDTH == 32 && ADDR_WIDTH == 8 && DEPTH <= 256) begin : g_256x32
      RM_IHPSG13_2P_256x32_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (wr_en),
          .A_WEN      (1'b1),
          .A_REN      (1'b0),
          .A_ADDR     (wr_addr),
          .A_DIN      (wr_data),
          .A_DLY      (1'b1),
          .A_DOUT     (),
          .A_BM       ({WIDTH{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({ADDR_WIDTH{1'b0}}),
          .A_BIST_DIN ({WIDTH{1'b0}}),
          .A_BIST_BM  ({WIDTH{1'b0}}),
          .B_CLK      (clk),
          .B_MEN      (rd_en),
          .B_WEN      (1'b0),
          .B_REN      (1'b1),
          .B_ADDR     (rd_addr),
          .B_DIN      ({WIDTH{1'b0}}),
          .B_DLY      (1'b1),
          .B_DOUT     (rd_data),
          .B_BM       ({WIDTH{1'b0}}),
          .B_BIST_CLK (1'b0),
          .B_BIST_EN  (1'b0),
          .B_BIST_MEN (1'b0),
          .B_BIST_WEN (1'b0),
          .B_BIST_REN (1'b0),
          .B_BIST_ADDR({ADDR_WIDTH{1'b0}}),
          .B_BIST_DIN ({WIDTH{1'b0}}),
          .B_BIST_BM  ({WIDTH{1'b0}})
      );
    end else begin : g_no_macro
      // no SRAM macro of this shape: the missing module stops elaboration on purpose
      mw_ram_2p_size_has_no_macro u_no_macro ();
    end
  endgenerate

endmodule
