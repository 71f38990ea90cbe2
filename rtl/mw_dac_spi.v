`include "mw_defs.vh"

module mw_dac_spi (
    input wire clk,
    input wire rst_n,

    input wire [`MW_SPI_DIV_W-1:0] cfg_div,
    input wire [`MW_SPI_CMD_W-1:0] cfg_cmd,

    input wire                 s_dac_valid,
    input wire [`MW_DAC_W-1:0] s_dac_word,

    output wire m_spi_sclk,
    output wire m_spi_mosi,
    output wire m_spi_cs_n,

    output wire                 frame_start,
    output wire [`MW_DAC_W-1:0] frame_word,
    output wire                 frame_done,
    output wire                 busy
);

  localparam PHASE_W = 6;
  localparam [PHASE_W-1:0] PHASE_HIGH_LAST = 6'd47;
  localparam [PHASE_W-1:0] PHASE_GAP = 6'd49;

  reg                           active_reg;
  reg  [           PHASE_W-1:0] phase_reg;
  reg  [     `MW_SPI_DIV_W-1:0] half_count_reg;
  reg  [     `MW_SPI_DIV_W-1:0] half_len_reg;
  reg  [`MW_SPI_FRAME_BITS-1:0] bits_reg;
  reg  [         `MW_DAC_W-1:0] word_reg;
  reg                           pend_valid_reg;
  reg  [         `MW_DAC_W-1:0] pend_word_reg;
  reg                           cs_n_reg;
  reg                           sclk_reg;
  reg                           mosi_reg;
  reg                           done_reg;

  wire                          half_end = (half_count_reg == half_len_reg - 8'd1);
  wire                          gap_last = active_reg && (phase_reg == PHASE_GAP) && half_end;
  wire                          start = pend_valid_reg && (!active_reg || gap_last);
  wire [     `MW_SPI_DIV_W-1:0] div_eff = (cfg_div == {`MW_SPI_DIV_W{1'b0}}) ? 8'd1 : cfg_div;

  // next frame position
  reg                           active_next;
  reg  [           PHASE_W-1:0] phase_next;
  reg  [     `MW_SPI_DIV_W-1:0] half_count_next;

  always @(*) begin
    active_next     = active_reg;
    phase_next      = phase_reg;
    half_count_next = half_count_reg;
    if (start) begin
      active_next     = 1'b1;
      phase_next      = {PHASE_W{1'b0}};
      half_count_next = {`MW_SPI_DIV_W{1'b0}};
    end else if (active_reg) begin
      if (half_end) begin
        half_count_next = {`MW_SPI_DIV_W{1'b0}};
        if (phase_reg == PHASE_GAP) begin
          active_next = 1'b0;
        end else begin
          phase_next = phase_reg + 6'd1;
        end
      end else begin
        half_count_next = half_count_reg + 8'd1;
      end
    end
  end

  // bit on the line for the next phase, msb first
  wire [`MW_SPI_FRAME_BITS-1:0] bits_next = start ? {cfg_cmd, pend_word_reg} : bits_reg;
  wire [                   4:0] bit_step = phase_next[5:1];
  wire [                   4:0] bit_shift = (bit_step >= 5'd23) ? 5'd23 : bit_step;
  wire [`MW_SPI_FRAME_BITS-1:0] bit_mask = {1'b1, {(`MW_SPI_FRAME_BITS - 1) {1'b0}}} >> bit_shift;
  wire                          in_frame = active_next && (phase_next != PHASE_GAP);

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg     <= 1'b0;
      phase_reg      <= {PHASE_W{1'b0}};
      half_count_reg <= {`MW_SPI_DIV_W{1'b0}};
      half_len_reg   <= 8'd1;
      bits_reg       <= {`MW_SPI_FRAME_BITS{1'b0}};
      word_reg       <= {`MW_DAC_W{1'b0}};
      pend_valid_reg <= 1'b0;
      pend_word_reg  <= {`MW_DAC_W{1'b0}};
      cs_n_reg       <= 1'b1;
      sclk_reg       <= 1'b0;
      mosi_reg       <= 1'b0;
      done_reg       <= 1'b0;
    end else begin
      active_reg     <= active_next;
      phase_reg      <= phase_next;
      half_count_reg <= half_count_next;
      bits_reg       <= bits_next;
      if (start) begin
        half_len_reg <= div_eff;
        word_reg     <= pend_word_reg;
      end

      if (s_dac_valid) begin
        pend_valid_reg <= 1'b1;
        pend_word_reg  <= s_dac_word;
      end else if (start) begin
        pend_valid_reg <= 1'b0;
      end

      cs_n_reg <= !in_frame;
      sclk_reg <= in_frame && phase_next[0] && (phase_next <= PHASE_HIGH_LAST);
      mosi_reg <= in_frame && |(bits_next & bit_mask);
      done_reg <= active_reg && !start && half_end && (phase_next == PHASE_GAP) && (phase_reg != PHASE_GAP);
    end
  end

  assign m_spi_sclk = sclk_reg;
  assign m_spi_mosi = mosi_reg;
  assign m_spi_cs_n = cs_n_reg;
  assign frame_start = start;
  assign frame_word = start ? pend_word_reg : word_reg;
  assign frame_done = done_reg;
  assign busy = pend_valid_reg || active_reg;

endmodule
