`include "mw_defs.vh"

module mw_track_bank (
    input wire clk,
    input wire rst_n,

    input wire                  smp_valid,
    input wire [           1:0] smp_data,
    input wire [`MW_TICK_W-1:0] tick,
    input wire                  epoch_stb,

    input wire [`MW_NCH-1:0] ch_enable,

    input  wire                   s_start_valid,
    input  wire [   `MW_CH_W-1:0] s_start_ch,
    input  wire [  `MW_NCO_W-1:0] s_start_carr,
    input  wire [  `MW_NCO_W-1:0] s_start_code,
    input  wire [ `MW_CHIP_W-1:0] s_start_chip,
    input  wire [  `MW_NCO_W-1:0] s_start_frac,
    input  wire [ `MW_TICK_W-1:0] s_start_tx_tick,
    input  wire [ `MW_TICK_W-1:0] s_start_tick,

    input  wire                   s_ho_valid,
    input  wire [   `MW_CH_W-1:0] s_ho_ch,
    input  wire [  `MW_NCO_W-1:0] s_ho_carr,
    input  wire [  `MW_NCO_W-1:0] s_ho_code,
    input  wire [ `MW_CHIP_W-1:0] s_ho_chip,
    input  wire [  `MW_NCO_W-1:0] s_ho_frac,
    input  wire [ `MW_TICK_W-1:0] s_ho_tx_tick,
    input  wire [ `MW_TICK_W-1:0] s_ho_tick,
    output wire                   ho_drop_evt,

    input wire                  s_txc_valid,
    input wire [  `MW_CH_W-1:0] s_txc_ch,
    input wire [ `MW_GEN_W-1:0] s_txc_gen,
    input wire [`MW_STEP_W-1:0] s_txc_ticks,

    input wire                     aid_valid,
    input wire [    `MW_NCO_W-1:0] carr_aid,
    input wire [    `MW_NCO_W-1:0] code_aid,
    input wire [`MW_AID_REM_W-1:0] code_aid_rem,

    input  wire                    s_code_wr,
    input  wire                    s_code_rd,
    input  wire [`MW_CODE_AW-1:0]  s_code_addr,
    input  wire [            31:0] s_code_wdata,
    output wire                    s_code_rvalid,
    output wire [            31:0] s_code_rdata,

    input  wire                    s_acq_rd,
    input  wire [`MW_CODE_AW-1:0]  s_acq_addr,
    output wire                    s_acq_rvalid,
    output wire [            31:0] s_acq_rdata,

    output wire [    `MW_NCH-1:0] dump_pending,
    input  wire [   `MW_CH_W-1:0] s_dump_sel,
    input  wire                   s_dump_ack,
    output wire [   `MW_ACC_W-1:0] s_dump_ie,
    output wire [   `MW_ACC_W-1:0] s_dump_qe,
    output wire [   `MW_ACC_W-1:0] s_dump_ip,
    output wire [   `MW_ACC_W-1:0] s_dump_qp,
    output wire [   `MW_ACC_W-1:0] s_dump_il,
    output wire [   `MW_ACC_W-1:0] s_dump_ql,
    output wire [  `MW_TICK_W-1:0] s_dump_tx_tick,
    output wire [   `MW_GEN_W-1:0] s_dump_gen,
    output wire                    s_dump_first,
    output wire [   `MW_NCO_W-1:0] s_dump_init_carr,
    output wire [   `MW_NCO_W-1:0] s_dump_init_code,

    input wire                 s_upd_valid,
    input wire [ `MW_CH_W-1:0] s_upd_ch,
    input wire [`MW_GEN_W-1:0] s_upd_gen,
    input wire [`MW_NCO_W-1:0] s_upd_carr,
    input wire [`MW_NCO_W-1:0] s_upd_code,

    output wire                       latch_done,
    output wire [     `MW_TICK_W-1:0] meas_tick,
    input  wire [       `MW_CH_W-1:0] s_meas_sel,
    output wire                       s_meas_valid,
    output wire [      `MW_GEN_W-1:0] s_meas_gen,
    output wire [     `MW_CHIP_W-1:0] s_meas_chip,
    output wire [      `MW_NCO_W-1:0] s_meas_frac,
    output wire [     `MW_TICK_W-1:0] s_meas_tx_tick,
    output wire [ `MW_CARR_CYC_W-1:0] s_meas_carr_cyc,
    output wire [      `MW_NCO_W-1:0] s_meas_carr_phase,

    output wire [            `MW_NCH-1:0] ch_running,
    output wire [`MW_NCH*`MW_GEN_W-1:0]  ch_gen,
    output wire [            `MW_NCH-1:0] start_err_evt,
    output wire [            `MW_NCH-1:0] deadline_evt,
    output wire [            `MW_NCH-1:0] overrun_evt
);

endmodule
