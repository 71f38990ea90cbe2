`include "mw_defs.vh"

module mw_discipline (
    input wire clk,
    input wire rst_n,

    input wire                       edge_stb,
    input wire                       tstep_stb,
    input wire [     `MW_STEP_W-1:0] tstep_ticks,
    input wire [`MW_PERIOD_MS_W-1:0] act_period_ms,

    input wire                  sol_done,
    input wire                  sol_valid,
    input wire [`MW_BIAS_W-1:0] sol_bias,

    input  wire [ `MW_STEER_W-1:0] shd_steer,
    input  wire [  `MW_GAIN_W-1:0] shd_kp,
    input  wire [  `MW_GAIN_W-1:0] shd_ki,
    input  wire [ `MW_SHIFT_W-1:0] shd_avg_shift,
    input  wire [ `MW_SHIFT_W-1:0] shd_rate_shift,
    input  wire [ `MW_SHIFT_W-1:0] shd_drift_shift,
    input  wire [  `MW_BIAS_W-1:0] shd_preset,
    input  wire                    shd_preset_arm,
    output wire                    preset_evt,

    input wire [   `MW_DAC_W-1:0] cfg_dac_center,
    input wire [   `MW_DAC_W-1:0] cfg_dac_min,
    input wire [   `MW_DAC_W-1:0] cfg_dac_max,
    input wire [  `MW_GAIN_W-1:0] cfg_aid_gain,
    input wire [   `MW_DAC_W-1:0] cfg_aid_ref,
    input wire [`MW_HOLD_N_W-1:0] cfg_hold_n,

    output wire                 m_dac_valid,
    output wire [`MW_DAC_W-1:0] m_dac_word,

    input wire                 spi_frame_start,
    input wire [`MW_DAC_W-1:0] spi_frame_word,
    input wire                 spi_frame_done,

    output wire                     aid_valid,
    output wire [    `MW_NCO_W-1:0] carr_aid,
    output wire [    `MW_NCO_W-1:0] code_aid,
    output wire [`MW_AID_REM_W-1:0] code_aid_rem,

    output wire                  disc_done,
    output wire [`MW_BIAS_W-1:0] disc_bias,
    output wire [`MW_RATE_W-1:0] disc_rate,
    output wire                  holdover,

    output wire [`MW_BIAS_W-1:0] stat_integ,
    output wire [`MW_RATE_W-1:0] stat_drift,
    output wire [`MW_BIAS_W-1:0] stat_bavg,
    output wire [ `MW_DAC_W-1:0] stat_dac_word,
    output wire                  sat_hi,
    output wire                  sat_lo,
    output wire                  sat_evt,
    output wire                  holdover_evt
);

endmodule
