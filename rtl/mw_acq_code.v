`include "mw_defs.vh"

module mw_acq_code (
    input wire clk,
    input wire rst_n,

    input wire       load,
    input wire [3:0] ch,
    input wire       abort,

    output wire                   m_code_rd,
    output wire [`MW_CODE_AW-1:0] m_code_addr,
    input  wire                   m_code_rvalid,
    input  wire [           31:0] m_code_rdata,

    output wire ready,

    input  wire [`MW_CHIP_W-1:0] chip,
    output wire                  chip_bit
);

  localparam CHIPS = `MW_CHIPS_PER_CODE;
  localparam WORDS = `MW_CODE_WORDS_PER_CH;
  localparam LAST_CHIPS = CHIPS - 32 * (WORDS - 1);
  localparam [4:0] LAST_WORD = `MW_CODE_LAST_WORD;

  reg                    loading_reg;
  reg  [            4:0] word_reg;
  reg  [            3:0] ch_reg;
  reg                    rd_reg;
  reg  [`MW_CODE_AW-1:0] addr_reg;
  reg                    stale_reg;
  reg                    ready_reg;
  reg  [      CHIPS-1:0] code_reg;

  // a request stays up until its data return, even across an abort or a new load
  wire                   word_back = rd_reg && m_code_rvalid;
  wire                   word_used = word_back && !stale_reg && loading_reg && !load && !abort;
  wire                   issue = !rd_reg && loading_reg && !load && !abort;

  always @(posedge clk) begin
    if (!rst_n) begin
      loading_reg <= 1'b0;
      word_reg    <= 5'd0;
      rd_reg      <= 1'b0;
      stale_reg   <= 1'b0;
      ready_reg   <= 1'b0;
    end else begin
      if (word_back) begin
        rd_reg <= 1'b0;
      end else if (issue) begin
        rd_reg <= 1'b1;
      end

      if (word_back) begin
        stale_reg <= 1'b0;
      end else if (rd_reg && (load || abort)) begin
        stale_reg <= 1'b1;
      end

      if (load) begin
        loading_reg <= 1'b1;
        word_reg    <= 5'd0;
        ready_reg   <= 1'b0;
      end else if (abort) begin
        loading_reg <= 1'b0;
      end else if (word_used) begin
        word_reg <= word_reg + 5'd1;
        if (word_reg == LAST_WORD) begin
          loading_reg <= 1'b0;
          ready_reg   <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (load) begin
      ch_reg <= ch;
    end
    if (issue) begin
      addr_reg <= {ch_reg, word_reg};
    end
  end

  // code register, word 31 holds 31 chips
  genvar w;
  generate
    for (w = 0; w < WORDS - 1; w = w + 1) begin : g_word
      always @(posedge clk) begin
        if (word_used && (word_reg == w)) begin
          code_reg[32*w+:32] <= m_code_rdata;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (word_used && (word_reg == LAST_WORD)) begin
      code_reg[CHIPS-1-:LAST_CHIPS] <= m_code_rdata[LAST_CHIPS-1:0];
    end
  end

  // chip lookup
  wire [2**`MW_CHIP_W-1:0] code_table = {{(2 ** `MW_CHIP_W - CHIPS) {1'b0}}, code_reg};

  assign chip_bit    = code_table[chip];
  assign m_code_rd   = rd_reg;
  assign m_code_addr = addr_reg;
  assign ready       = ready_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_rdata = m_code_rdata[31];
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
