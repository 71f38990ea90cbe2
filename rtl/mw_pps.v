`include "mw_defs.vh"

module mw_pps (
    input wire                  clk,
    input wire                  rst_n,
    input wire [`MW_TICK_W-1:0] tick,

    input wire                   s_target_valid,
    input wire [ `MW_TICK_W-1:0] s_target_tick,
    input wire [`MW_TFRAC_W-1:0] s_target_frac,

    input wire [`MW_WIDTH_W-1:0] act_width,
    input wire [`MW_PERIOD_MS_W-1:0] act_period_ms,

    output wire                      pps,
    output wire                      edge_stb,
    output wire                      corr_evt,
    output wire [`MW_CORR_PS_W-1:0]  corr_ps,
    output wire [   `MW_TICK_W-1:0]  edge_tick,
    output wire                      late_evt,
    output wire [              31:0] pps_count
);

endmodule
