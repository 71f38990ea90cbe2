`include "mw_defs.vh"

module mw_timebase (
    input wire clk,
    input wire rst_n,

    input wire       s_sample_valid,
    input wire [1:0] s_sample_data,

    output wire                   smp_valid,
    output wire [            1:0] smp_data,
    output wire [`MW_TICK_W-1:0]  tick,
    output wire                   cadence_evt,

    input  wire                   run_req,
    input  wire [`MW_TICK_W-1:0]  start_tick,
    output wire                   running,
    output wire                   run_err_evt,

    input  wire [`MW_PERIOD_MS_W-1:0] shd_period_ms,
    input  wire [      `MW_PS_W-1:0] shd_cable_ps,
    input  wire [      `MW_PS_W-1:0] shd_user_ps,
    input  wire [   `MW_WIDTH_W-1:0] shd_width,
    input  wire [    `MW_STEP_W-1:0] shd_step,
    input  wire                      shd_step_arm,
    output wire                      step_evt,

    output wire [`MW_PERIOD_MS_W-1:0] act_period_ms,
    output wire [   `MW_WIDTH_W-1:0] act_width,

    output wire        epoch_stb,
    output wire [31:0] epoch_count,

    input wire                    disc_done,
    input wire [  `MW_BIAS_W-1:0] disc_bias,
    input wire [  `MW_RATE_W-1:0] disc_rate,
    input wire                    disc_holdover,

    input  wire                   edge_stb,
    output wire                   m_target_valid,
    output wire [ `MW_TICK_W-1:0] m_target_tick,
    output wire [`MW_TFRAC_W-1:0] m_target_frac,
    output wire                   clamp_evt,

    output wire                  tstep_stb,
    output wire [`MW_STEP_W-1:0] tstep_ticks
);

endmodule
