`include "mw_defs.vh"

module mw_time_solution (
    input wire clk,
    input wire rst_n,

    input wire                  edge_stb,
    input wire                  tstep_stb,
    input wire [`MW_STEP_W-1:0] tstep_ticks,

    input  wire                        latch_done,
    input  wire [      `MW_TICK_W-1:0] meas_tick,
    output wire [        `MW_CH_W-1:0] m_meas_sel,
    input  wire                        m_meas_valid,
    input  wire [       `MW_GEN_W-1:0] m_meas_gen,
    input  wire [      `MW_CHIP_W-1:0] m_meas_chip,
    input  wire [       `MW_NCO_W-1:0] m_meas_frac,
    input  wire [      `MW_TICK_W-1:0] m_meas_tx_tick,
    input  wire [  `MW_CARR_CYC_W-1:0] m_meas_carr_cyc,
    input  wire [       `MW_NCO_W-1:0] m_meas_carr_phase,

    input wire [                 `MW_NCH-1:0] ch_enable,
    input wire [                 `MW_NCH-1:0] ch_lock,
    input wire [      `MW_NCH*`MW_GEN_W-1:0] ch_gen,
    input wire [   `MW_NCH*`MW_WEIGHT_W-1:0] ch_weight,

    input wire                shd_single,
    input wire [`MW_CH_W-1:0] shd_single_ch,
    input wire [`MW_THRESH_W-1:0] cfg_median_thresh,
    input wire [`MW_THRESH_W-1:0] cfg_slew_limit,
    input wire                    holdover,

    input  wire                        s_pred_wr,
    input  wire [        `MW_CH_W-1:0] s_pred_ch,
    input  wire [`MW_PRED_FIELD_W-1:0] s_pred_field,
    input  wire [                31:0] s_pred_wdata,
    input  wire                        s_pred_commit,
    input  wire [        `MW_CH_W-1:0] s_pred_commit_ch,
    input  wire [        `MW_CH_W-1:0] s_pred_rd_ch,
    input  wire [`MW_PRED_FIELD_W-1:0] s_pred_rd_field,
    output wire [                31:0] s_pred_rdata,
    output wire [         `MW_NCH-1:0] pred_committed,

    output wire                  sol_done,
    output wire                  sol_valid,
    output wire [`MW_BIAS_W-1:0] sol_bias,
    output wire [`MW_BIAS_W-1:0] sol_raw_bias,
    output wire [`MW_BIAS_W-1:0] sol_toffs,
    output wire [   `MW_NCH-1:0] sol_used,
    output wire [   `MW_CH_W-1:0] sol_count,
    output wire [`MW_TICK_W-1:0] sol_tick,

    input  wire [  `MW_CH_W-1:0] res_rd_ch,
    output wire [`MW_BIAS_W-1:0] res_rd_data,
    output wire [           2:0] res_rd_status
);

endmodule
