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

endmodule
