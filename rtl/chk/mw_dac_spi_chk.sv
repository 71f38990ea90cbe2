`include "mw_defs.vh"

module mw_dac_spi_chk (
    input logic clk,
    input logic rst_n,

    input logic                 s_dac_valid,
    input logic                 m_spi_sclk,
    input logic                 m_spi_mosi,
    input logic                 m_spi_cs_n,
    input logic                 frame_start,
    input logic [`MW_DAC_W-1:0] frame_word,
    input logic                 frame_done,
    input logic                 busy,

    input logic                     pend_valid_reg,
    input logic [`MW_SPI_DIV_W-1:0] half_len_reg
);

  logic                          sclk_prev_reg;
  logic                          cs_n_prev_reg;
  logic [                   5:0] rise_count_reg;
  logic [       `MW_SPI_DIV_W:0] cs_high_count_reg;
  logic [`MW_SPI_FRAME_BITS-1:0] shift_reg;
  logic [     `MW_SPI_DIV_W-1:0] frame_half_reg;
  logic [         `MW_DAC_W-1:0] frame_word_reg;

  // frame seen on the pins
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sclk_prev_reg     <= 1'b0;
      cs_n_prev_reg     <= 1'b1;
      rise_count_reg    <= '0;
      cs_high_count_reg <= '1;
      shift_reg         <= '0;
      frame_half_reg    <= 8'd1;
      frame_word_reg    <= '0;
    end else begin
      sclk_prev_reg <= m_spi_sclk;
      cs_n_prev_reg <= m_spi_cs_n;
      if (frame_start) begin
        rise_count_reg <= '0;
        frame_half_reg <= half_len_reg;
        frame_word_reg <= frame_word;
      end else if (m_spi_sclk && !sclk_prev_reg) begin
        rise_count_reg <= rise_count_reg + 6'd1;
        shift_reg      <= {shift_reg[`MW_SPI_FRAME_BITS-2:0], m_spi_mosi};
      end
      if (!m_spi_cs_n) begin
        cs_high_count_reg <= '0;
      end else if (cs_high_count_reg != '1) begin
        cs_high_count_reg <= cs_high_count_reg + 1'b1;
      end
    end
  end

  // reset and idle levels
  a_spi_reset :
  assert property (@(posedge clk) !rst_n |=> m_spi_cs_n && !m_spi_sclk);
  a_sclk_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) m_spi_sclk |-> !m_spi_cs_n);
  a_mosi_stable_high :
  assert property (@(posedge clk) disable iff (!rst_n) m_spi_sclk && sclk_prev_reg |-> $stable(
      m_spi_mosi
  ));

  // frame shape
  a_done_at_cs_rise :
  assert property (@(posedge clk) disable iff (!rst_n) frame_done == (m_spi_cs_n && !cs_n_prev_reg));
  a_frame_bits :
  assert property (@(posedge clk) disable iff (!rst_n) frame_done |-> rise_count_reg == 6'd24);
  a_frame_word_sent :
  assert property (@(posedge clk) disable iff (!rst_n) frame_done |-> shift_reg[`MW_DAC_W-1:0] == frame_word_reg);
  a_cs_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      !m_spi_cs_n && cs_n_prev_reg |-> cs_high_count_reg >= {1'b0, frame_half_reg});

  // pending word
  a_start_from_pending :
  assert property (@(posedge clk) disable iff (!rst_n) frame_start |-> pend_valid_reg && busy);
  a_busy_while_pending :
  assert property (@(posedge clk) disable iff (!rst_n) pend_valid_reg || !m_spi_cs_n |-> busy);
  a_pending_taken :
  assert property (@(posedge clk) disable iff (!rst_n) s_dac_valid && !busy |=> frame_start);

  // cover points
  c_word_while_busy :
  cover property (@(posedge clk) disable iff (!rst_n) s_dac_valid && busy);
  c_word_replaced :
  cover property (@(posedge clk) disable iff (!rst_n) s_dac_valid && pend_valid_reg);

endmodule

bind mw_dac_spi mw_dac_spi_chk u_mw_dac_spi_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_dac_valid   (s_dac_valid),
    .m_spi_sclk    (m_spi_sclk),
    .m_spi_mosi    (m_spi_mosi),
    .m_spi_cs_n    (m_spi_cs_n),
    .frame_start   (frame_start),
    .frame_word    (frame_word),
    .frame_done    (frame_done),
    .busy          (busy),
    .pend_valid_reg(pend_valid_reg),
    .half_len_reg  (half_len_reg)
);
