module mw_ram_1p #(
    parameter DEPTH = 1024,
    parameter WIDTH = 64,
    parameter ADDR_WIDTH = 10
) (
    input  wire                  clk,
    input  wire                  en,
    input  wire                  we,
    input  wire [ADDR_WIDTH-1:0] addr,
    input  wire [     WIDTH-1:0] wdata,
    output wire [     WIDTH-1:0] rdata
);

  localparam BITS = DEPTH * WIDTH;
  localparam FLOP_LIMIT = 4096;

  generate
    if (BITS <= FLOP_LIMIT) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            mem[addr] <= wdata;
          end else begin
            rdata_reg <= mem[addr];
          end
        end
      end

      assign rdata = rdata_reg;
    end else if (WIDTH == 64 && ADDR_WIDTH == 10 && DEPTH <= 1024) begin : g_1024x64
      RM_IHPSG13_1P_1024x64_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (en),
          .A_WEN      (we),
          .A_REN      (~we),
          .A_ADDR     (addr),
          .A_DIN      (wdata),
          .A_DLY      (1'b1),
          .A_DOUT     (rdata),
          .A_BM       ({WIDTH{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({ADDR_WIDTH{1'b0}}),
          .A_BIST_DIN ({WIDTH{1'b0}}),
          .A_BIST_BM  ({WIDTH{1'b0}})
      );
    end else begin : g_no_macro
      // no SRAM macro of this shape: the missing module stops elaboration on purpose
      mw_ram_1p_size_has_no_macro u_no_macro ();
    end
  endgenerate

endmodule
