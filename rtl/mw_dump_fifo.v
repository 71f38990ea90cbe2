`include "mw_defs.vh"

module mw_dump_fifo (
    input wire clk,
    input wire rst_n,

    input wire        s_rec_valid,
    input wire        s_rec_first,
    input wire [31:0] s_rec_data,

    input  wire        s_pop,
    output wire        s_pop_empty,
    output wire [31:0] s_pop_data,

    input  wire [`MW_FIFO_LEVEL_W-1:0] cfg_thresh,
    output wire [`MW_FIFO_LEVEL_W-1:0] level,
    output wire [                31:0] drop_count,
    output wire                        drop_evt,
    output wire                        avail_evt
);

endmodule
