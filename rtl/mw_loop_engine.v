`include "mw_defs.vh"

module mw_loop_engine (
    input wire clk,
    input wire rst_n,

    input  wire [    `MW_NCH-1:0] dump_pending,
    output wire [   `MW_CH_W-1:0] m_dump_sel,
    output wire                   m_dump_ack,
    input  wire [  `MW_ACC_W-1:0] m_dump_ie,
    input  wire [  `MW_ACC_W-1:0] m_dump_qe,
    input  wire [  `MW_ACC_W-1:0] m_dump_ip,
    input  wire [  `MW_ACC_W-1:0] m_dump_qp,
    input  wire [  `MW_ACC_W-1:0] m_dump_il,
    input  wire [  `MW_ACC_W-1:0] m_dump_ql,
    input  wire [ `MW_TICK_W-1:0] m_dump_tx_tick,
    input  wire [  `MW_GEN_W-1:0] m_dump_gen,
    input  wire                   m_dump_first,
    input  wire [  `MW_NCO_W-1:0] m_dump_init_carr,
    input  wire [  `MW_NCO_W-1:0] m_dump_init_code,

    output wire                 m_upd_valid,
    output wire [ `MW_CH_W-1:0] m_upd_ch,
    output wire [`MW_GEN_W-1:0] m_upd_gen,
    output wire [`MW_NCO_W-1:0] m_upd_carr,
    output wire [`MW_NCO_W-1:0] m_upd_code,

    input wire [`MW_NCH*`MW_GEN_W-1:0] ch_gen,

    input wire [`MW_GAIN_W-1:0] cfg_pll_k1,
    input wire [`MW_GAIN_W-1:0] cfg_pll_k2,
    input wire [`MW_GAIN_W-1:0] cfg_pll_k3,
    input wire [`MW_GAIN_W-1:0] cfg_fll_k1,
    input wire [`MW_GAIN_W-1:0] cfg_fll_k2,
    input wire [`MW_GAIN_W-1:0] cfg_dll_k,
    input wire [            31:0] cfg_lock,
    input wire [            31:0] cfg_cn0,
    input wire [   `MW_NCH-1:0] cfg_nav_raw,

    output wire        m_rec_valid,
    output wire        m_rec_first,
    output wire [31:0] m_rec_data,

    output wire [            `MW_NCH-1:0] ch_lock,
    output wire [            `MW_NCH-1:0] ch_fll,
    output wire [            `MW_NCH-1:0] ch_bitsync,
    output wire [`MW_NCH*`MW_CN0_W-1:0]  ch_cn0,
    output wire [            `MW_NCH-1:0] lock_lost_evt
);

endmodule
