`ifndef MW_DEFS_VH
`define MW_DEFS_VH

// clock and sample frame
`define MW_CLKS_PER_SAMPLE 5
`define MW_SAMPLES_PER_CHIP 16
`define MW_TICKS_PER_CHIP 80
`define MW_TICKS_PER_MS 81840
`define MW_SAMPLES_PER_MS 16368
`define MW_CHIPS_PER_CODE 1023

// word lengths
`define MW_TICK_W 48
`define MW_TFRAC_W 48
`define MW_BIAS_W 64
`define MW_BIAS_FRAC_W 32
`define MW_RATE_W 64
`define MW_RATE_FRAC_W 48
`define MW_PS_W 32
`define MW_CORR_PS_W 16
`define MW_STEP_W 32
`define MW_PERIOD_MS_W 10
`define MW_PERIOD_MS_MIN 10
`define MW_PERIOD_MS_MAX 1000
`define MW_WIDTH_W 24
`define MW_NCO_W 32
`define MW_CHIP_W 10
`define MW_ACC_W 18
`define MW_CARR_CYC_W 32
`define MW_DAC_W 20
`define MW_AID_REM_W 11
`define MW_AID_DIV 1540
`define MW_GAIN_W 32
`define MW_SHIFT_W 5
`define MW_CN0_W 16
`define MW_WEIGHT_W 16
`define MW_HOLD_N_W 16
`define MW_PRED_C0_W 64
`define MW_PRED_C1_W 32
`define MW_PRED_C2_W 32
`define MW_THRESH_W 32

// channels
// a layout unit may build the bank with fewer channels
`ifndef MW_NCH
`define MW_NCH 12
`endif
`define MW_CH_W 4
`define MW_GEN_W 4

// code ram
`define MW_CODE_WORDS_PER_CH 32
`define MW_CODE_DEPTH 512
`define MW_CODE_AW 9
`define MW_CODE_WORDS 384

// dump fifo
`define MW_FIFO_DEPTH 256
`define MW_FIFO_AW 8
`define MW_FIFO_LEVEL_W 9
`define MW_REC_MAX_WORDS 8

// spi frame
`define MW_SPI_FRAME_BITS 24
`define MW_SPI_DIV_W 8
`define MW_SPI_CMD_W 4

// steering modes
`define MW_STEER_W 2
`define MW_STEER_NORMAL 2'd0
`define MW_STEER_HOLDOVER 2'd1
`define MW_STEER_MEASURE 2'd2

// prediction fields on the solution's host port
`define MW_PRED_FIELD_W 3
`define MW_PRED_C0_LO 3'd0
`define MW_PRED_C0_HI 3'd1
`define MW_PRED_C1 3'd2
`define MW_PRED_C2 3'd3
`define MW_PRED_TREF_LO 3'd4
`define MW_PRED_TREF_HI 3'd5

// interrupt status bits
`define MW_IRQ_W 17
`define MW_IRQ_CADENCE 0
`define MW_IRQ_PPS_POSTED 1
`define MW_IRQ_PPS_CLAMP 2
`define MW_IRQ_PPS_LATE 3
`define MW_IRQ_EPOCH 4
`define MW_IRQ_HOLDOVER 5
`define MW_IRQ_DAC_SAT 6
`define MW_IRQ_FIFO_DROP 7
`define MW_IRQ_FIFO_AVAIL 8
`define MW_IRQ_START_ERR 9
`define MW_IRQ_DEADLINE 10
`define MW_IRQ_LOCK_LOST 11
`define MW_IRQ_OVERRUN 12
`define MW_IRQ_ACQ_DONE 13
`define MW_IRQ_STEP 14
`define MW_IRQ_HANDOVER_DROP 15
`define MW_IRQ_RUN_ERR 16

// register map, byte addresses
`define MW_APB_AW 16
`define MW_ID_VALUE 32'h4d57_0100

`define MW_REG_ID 16'h0000
`define MW_REG_CTRL 16'h0004
`define MW_REG_STATUS 16'h0008
`define MW_REG_IRQ_STATUS 16'h000c
`define MW_REG_IRQ_ENABLE 16'h0010
`define MW_REG_TICK_LO 16'h0018
`define MW_REG_TICK_HI 16'h001c

`define MW_REG_PERIOD 16'h0100
`define MW_REG_CABLE_PS 16'h0104
`define MW_REG_USER_PS 16'h0108
`define MW_REG_WIDTH 16'h010c
`define MW_REG_STEP 16'h0110
`define MW_REG_STEP_CTRL 16'h0114
`define MW_REG_START_LO 16'h0118
`define MW_REG_START_HI 16'h011c
`define MW_REG_CORR_PS 16'h0120
`define MW_REG_EDGE_LO 16'h0124
`define MW_REG_EDGE_HI 16'h0128
`define MW_REG_PPS_COUNT 16'h012c
`define MW_REG_EPOCH_COUNT 16'h0130
`define MW_REG_TB_STATUS 16'h0134

`define MW_REG_MODE 16'h0200
`define MW_REG_KP 16'h0204
`define MW_REG_KI 16'h0208
`define MW_REG_FILTER 16'h020c
`define MW_REG_PRESET_LO 16'h0210
`define MW_REG_PRESET_HI 16'h0214
`define MW_REG_PRESET_CTRL 16'h0218
`define MW_REG_DAC_CENTER 16'h021c
`define MW_REG_DAC_MIN 16'h0220
`define MW_REG_DAC_MAX 16'h0224
`define MW_REG_AID_GAIN 16'h0228
`define MW_REG_AID_REF 16'h022c
`define MW_REG_HOLD_N 16'h0230
`define MW_REG_SPI_CFG 16'h0234
`define MW_REG_DAC_WORD 16'h0238
`define MW_REG_DISC_STATUS 16'h023c
`define MW_REG_INTEG_LO 16'h0240
`define MW_REG_INTEG_HI 16'h0244
`define MW_REG_DRIFT_LO 16'h0248
`define MW_REG_DRIFT_HI 16'h024c
`define MW_REG_BAVG_LO 16'h0250
`define MW_REG_BAVG_HI 16'h0254
`define MW_REG_RATE_LO 16'h0258
`define MW_REG_RATE_HI 16'h025c
`define MW_REG_CARR_AID 16'h0260
`define MW_REG_CODE_AID 16'h0264

`define MW_REG_MEDIAN_THRESH 16'h0300
`define MW_REG_SLEW_LIMIT 16'h0304
`define MW_REG_RAW_BIAS_LO 16'h0308
`define MW_REG_RAW_BIAS_HI 16'h030c
`define MW_REG_BIAS_LO 16'h0310
`define MW_REG_BIAS_HI 16'h0314
`define MW_REG_TOFFS_LO 16'h0318
`define MW_REG_TOFFS_HI 16'h031c
`define MW_REG_SOL_STATUS 16'h0320
`define MW_REG_SOL_TICK_LO 16'h0324
`define MW_REG_SOL_TICK_HI 16'h0328
`define MW_REG_SOL_COUNT 16'h032c

`define MW_REG_PLL_K1 16'h0400
`define MW_REG_PLL_K2 16'h0404
`define MW_REG_PLL_K3 16'h0408
`define MW_REG_FLL_K1 16'h040c
`define MW_REG_FLL_K2 16'h0410
`define MW_REG_DLL_K 16'h0414
`define MW_REG_LOCK_CFG 16'h0418
`define MW_REG_CN0_CFG 16'h041c
`define MW_REG_NAV_RAW 16'h0420

`define MW_REG_ACQ_BASE 16'h0500
`define MW_REG_ACQ_LAST 16'h05fc
`define MW_REG_ACQ_CMD 16'h0500
`define MW_REG_ACQ_CFG 16'h0504
`define MW_REG_ACQ_IF 16'h0508
`define MW_REG_ACQ_DOPP 16'h050c
`define MW_REG_ACQ_RATIO 16'h0510
`define MW_REG_ACQ_DWELL 16'h0514
`define MW_REG_ACQ_STATUS 16'h0518
`define MW_REG_ACQ_PEAK 16'h051c
`define MW_REG_ACQ_SECOND 16'h0520
`define MW_REG_ACQ_CELL 16'h0524
`define MW_REG_ACQ_NOISE_LO 16'h0528
`define MW_REG_ACQ_NOISE_HI 16'h052c
`define MW_REG_ACQ_DWELL_PEAK 16'h0530
`define MW_REG_ACQ_DWELL_CELL 16'h0534
`define MW_REG_ACQ_CAPT_LO 16'h0538
`define MW_REG_ACQ_CAPT_HI 16'h053c
`define MW_REG_ACQ_HO_CARR 16'h0540
`define MW_REG_ACQ_HO_CODE 16'h0544
`define MW_REG_ACQ_HO_CHIP 16'h0548
`define MW_REG_ACQ_HO_FRAC 16'h054c
`define MW_REG_ACQ_HO_START_LO 16'h0550
`define MW_REG_ACQ_HO_START_HI 16'h0554
`define MW_REG_ACQ_HO_TX_LO 16'h0558
`define MW_REG_ACQ_HO_TX_HI 16'h055c
`define MW_REG_ACQ_CLOCKS 16'h0560

`define MW_REG_FIFO_DATA 16'h0600
`define MW_REG_FIFO_LEVEL 16'h0604
`define MW_REG_FIFO_DROPS 16'h0608
`define MW_REG_FIFO_THRESH 16'h060c

// per-channel window: base + channel * stride + offset
`define MW_REG_CH_BASE 16'h1000
`define MW_REG_CH_STRIDE 16'h0100
`define MW_CH_CTRL 8'h00
`define MW_CH_CMD 8'h04
`define MW_CH_INIT_CARR 8'h08
`define MW_CH_INIT_CODE 8'h0c
`define MW_CH_INIT_CHIP 8'h10
`define MW_CH_INIT_FRAC 8'h14
`define MW_CH_INIT_TX_LO 8'h18
`define MW_CH_INIT_TX_HI 8'h1c
`define MW_CH_INIT_START_LO 8'h20
`define MW_CH_INIT_START_HI 8'h24
`define MW_CH_STATUS 8'h28
`define MW_CH_CN0 8'h2c
`define MW_CH_PRED_C0_LO 8'h30
`define MW_CH_PRED_C0_HI 8'h34
`define MW_CH_PRED_C1 8'h38
`define MW_CH_PRED_C2 8'h3c
`define MW_CH_PRED_TREF_LO 8'h40
`define MW_CH_PRED_TREF_HI 8'h44
`define MW_CH_WEIGHT 8'h48
`define MW_CH_RESID_LO 8'h4c
`define MW_CH_RESID_HI 8'h50
`define MW_CH_RESID_STATUS 8'h54
`define MW_CH_TXCORR 8'h58

// channel command bits
`define MW_CMD_START 0
`define MW_CMD_COMMIT 1
`define MW_CMD_TXCORR 2
`define MW_CMD_GEN_LSB 4

// channel status bits
`define MW_CHS_RUNNING 0
`define MW_CHS_LOCK 1
`define MW_CHS_FLL 2
`define MW_CHS_BITSYNC 3
`define MW_CHS_GEN_LSB 4
`define MW_CHS_START_ERR 8
`define MW_CHS_DEADLINE 9
`define MW_CHS_OVERRUN 10
`define MW_CHS_HO_DROP 11
`define MW_CHS_PRED 12
`define MW_CHS_TXC_REFUSED 13
`define MW_CHS_LAGGED 14

`define MW_REG_CODE_BASE 16'h4000
`define MW_REG_CODE_LAST 16'h45fc

// reset values
`define MW_RST_PERIOD 10'd1000
`define MW_RST_WIDTH 24'd8184
`define MW_RST_DAC_CENTER 20'h80000
`define MW_RST_DAC_MIN 20'h00000
`define MW_RST_DAC_MAX 20'hfffff
`define MW_RST_AID_REF 20'h80000
`define MW_RST_HOLD_N 16'd10
`define MW_RST_SPI_DIV 8'd2
`define MW_RST_SPI_CMD 4'h1
`define MW_RST_WEIGHT 16'd1
`define MW_RST_FIFO_THRESH 9'd1

// register fields
`define MW_CTRL_RUN 0
`define MW_STS_RUNNING 0
`define MW_STS_HOLDOVER 1
`define MW_STS_DAC_HIGH 2
`define MW_STS_DAC_LOW 3
`define MW_STS_FIFO_NOT_EMPTY 4
`define MW_STS_SPI_BUSY 5
`define MW_STS_PERIOD_LSB 8
`define MW_TBS_PERIOD_LSB 0
`define MW_TBS_CLAMP 16
`define MW_TBS_EMPTY 17
`define MW_ARM 0
`define MW_START_HI_W 16
`define MW_MODE_STEER_LSB 0
`define MW_MODE_SINGLE 4
`define MW_MODE_SINGLE_CH_LSB 8
`define MW_FILTER_AVG_LSB 0
`define MW_FILTER_RATE_LSB 8
`define MW_FILTER_DRIFT_LSB 16
`define MW_SPI_CFG_DIV_LSB 0
`define MW_SPI_CFG_CMD_LSB 8
`define MW_DS_HOLDOVER 0
`define MW_DS_DAC_HIGH 1
`define MW_DS_DAC_LOW 2
`define MW_DS_AUTO_HOLDOVER 3
`define MW_DS_MEASURE 4
`define MW_SOLS_USED_LSB 0
`define MW_SOLS_COUNT_LSB 16
`define MW_SOLS_VALID 24
`define MW_RES_USED 0
`define MW_RES_MEASURED 1
`define MW_RES_REJECTED 2
`define MW_RES_STATUS_W 3
`define MW_CH_CTRL_ENABLE 0
`define MW_CHS_STICKY_LSB 8
`define MW_CHS_STICKY_W 4
`define MW_CODE_LAST_WORD 31
`define MW_CODE_LAST_BIT 31
`define MW_LOOP_GAIN_USED_W 21
`define MW_LOCK_CFG_USED_W 28
`define MW_CN0_WIN_LSB 0
`define MW_CN0_WIN_W 3
`define MW_CN0_BS_N_LSB 8
`define MW_CN0_BS_N_W 8

// acquisition sizes and formats
// a testbench may build the top with a smaller search
`ifndef MW_ACQ_GROUPS
`define MW_ACQ_GROUPS 16
`endif
`ifndef MW_ACQ_BINS
`define MW_ACQ_BINS 21
`endif
`ifndef MW_ACQ_MS
`define MW_ACQ_MS 4
`endif
// a layout unit may build the search core with fewer taps, and must then
// give the tap index width with them
`ifndef MW_ACQ_TAPS
`define MW_ACQ_TAPS 128
`endif
`ifndef MW_ACQ_TAP_W
`define MW_ACQ_TAP_W 7
`endif
`define MW_ACQ_DECIM 8
`define MW_ACQ_MS_SAMPLES 2046
`define MW_ACQ_PHASES 2046
`define MW_ACQ_PHASE_W 11
`define MW_ACQ_BIN_W 5
`define MW_ACQ_DBIN_W 6
`define MW_ACQ_SMP_W 4
`define MW_ACQ_SMP_MAX 7
`define MW_ACQ_CAPT_AW 10
`define MW_ACQ_CAPT_WORD_W 64
`define MW_ACQ_WIPE_W 7
`define MW_ACQ_ACC_W 18
`define MW_ACQ_HOLD_SHIFT 6
`define MW_ACQ_HOLD_W 12
`define MW_ACQ_POWER_W 23
`define MW_ACQ_CELL_W 25
`define MW_ACQ_NOISE_W 48
`define MW_ACQ_SCALE_W 3
`define MW_ACQ_ATTEMPT_W 3
`define MW_ACQ_THRESH_W 16
`define MW_ACQ_THRESH_FRAC 8
`define MW_ACQ_COUNT_W 32
`define MW_ACQ_BIN_STEP 32'd131200
`define MW_ACQ_CODE_RECIP 32'd2788940
`define MW_ACQ_CODE_NOMINAL 32'h1000_0000
`define MW_ACQ_HO_LEAD 1024
`define MW_ACQ_TICKS_PER_CHIP 80

// acquisition states as reported
`define MW_ACQ_STATE_W 2
`define MW_ACQ_IDLE 2'd0
`define MW_ACQ_CAPTURE 2'd1
`define MW_ACQ_SEARCH 2'd2
`define MW_ACQ_DWELL 2'd3

// acquisition register fields
`define MW_ACQ_CMD_START 0
`define MW_ACQ_CMD_ABORT 1
`define MW_ACQ_CFG_CH_LSB 0
`define MW_ACQ_CFG_SCALE_LSB 4
`define MW_ACQ_CFG_ATTEMPTS_LSB 8
`define MW_ACQ_CFG_HANDOVER 12
`define MW_ACQ_ST_BUSY 0
`define MW_ACQ_ST_DONE 1
`define MW_ACQ_ST_DETECTED 2
`define MW_ACQ_ST_ABORTED 3
`define MW_ACQ_ST_HANDOVER 4
`define MW_ACQ_ST_REFUSED 5
`define MW_ACQ_ST_HO_DROP 6
`define MW_ACQ_ST_ATTEMPTS_LSB 8
`define MW_ACQ_ST_STATE_LSB 12
`define MW_ACQ_CELL_BIN_LSB 16
`define MW_RST_ACQ_CFG 32'h0000_1430
`define MW_RST_ACQ_IF 32'h4000_0000
`define MW_RST_ACQ_RATIO 16'h0100
`define MW_RST_ACQ_DWELL 16'h03ab

// carrier loop modes of a channel
`define MW_LMODE_W 2
`define MW_LMODE_WIDE 2'd0
`define MW_LMODE_NARROW 2'd1
`define MW_LMODE_TRIAL 2'd2
`define MW_LMODE_LOCKED 2'd3

// wide FLL: half a cycle in angle LSBs, and the settle test of its readings
`define MW_FLL_HALF_CYCLE 21'sd524288
`define MW_FLL_SETTLE_LIMIT 21'sd131072
`define MW_FLL_SETTLE_N 8'd8

// readings in a row beyond a quarter cycle that return a channel to the wide FLL
`define MW_FLL_OUTSIDE_LIMIT 21'sd262144
`define MW_FLL_OUTSIDE_W 3
`define MW_FLL_OUTSIDE_N 4'd8

// loop engine steps of one dump
`define MW_LSTEP_W 7
`define MW_LSTEP_IDLE 7'd0
`define MW_LSTEP_CORDIC_E 7'd1
`define MW_LSTEP_WAIT_E 7'd2
`define MW_LSTEP_WAIT_L 7'd3
`define MW_LSTEP_ENVELOPE 7'd4
`define MW_LSTEP_ABS 7'd5
`define MW_LSTEP_DIV_DLL 7'd6
`define MW_LSTEP_TAKE_B 7'd7
`define MW_LSTEP_TAKE_C 7'd8
`define MW_LSTEP_TAKE_D 7'd9
`define MW_LSTEP_CROSS_LO 7'd10
`define MW_LSTEP_CROSS_HI 7'd11
`define MW_LSTEP_NORM 7'd12
`define MW_LSTEP_WAIT_P 7'd13
`define MW_LSTEP_GAIN_K2 7'd14
`define MW_LSTEP_GAIN_K1 7'd15
`define MW_LSTEP_TAKE_K2 7'd16
`define MW_LSTEP_TAKE_K1 7'd17
`define MW_LSTEP_LOCK_FILT 7'd18
`define MW_LSTEP_LOCK_MUL 7'd19
`define MW_LSTEP_CN0_IN 7'd20
`define MW_LSTEP_LOCK_PASS 7'd21
`define MW_LSTEP_LOCK_COUNT 7'd22
`define MW_LSTEP_CN0_QQ 7'd23
`define MW_LSTEP_WAIT_F 7'd24
`define MW_LSTEP_GAIN_F2 7'd25
`define MW_LSTEP_TAKE_F1 7'd26
`define MW_LSTEP_TAKE_F2 7'd27
`define MW_LSTEP_A_K3_LO 7'd28
`define MW_LSTEP_A_K3_HI 7'd29
`define MW_LSTEP_A_F2_LO 7'd30
`define MW_LSTEP_A_F2_HI 7'd31
`define MW_LSTEP_A_SAT 7'd32
`define MW_LSTEP_F_K2_LO 7'd33
`define MW_LSTEP_F_K2_HI 7'd34
`define MW_LSTEP_F_F1_LO 7'd35
`define MW_LSTEP_F_F1_HI 7'd36
`define MW_LSTEP_F_A_LO 7'd37
`define MW_LSTEP_F_A_HI 7'd38
`define MW_LSTEP_F_SAT 7'd39
`define MW_LSTEP_V_K1_LO 7'd40
`define MW_LSTEP_V_K1_HI 7'd41
`define MW_LSTEP_V_SAT 7'd42
`define MW_LSTEP_AID_SUM 7'd43
`define MW_LSTEP_AID_NUM 7'd44
`define MW_LSTEP_WAIT_DLL 7'd45
`define MW_LSTEP_GAIN_D 7'd46
`define MW_LSTEP_GAIN_D_WAIT 7'd47
`define MW_LSTEP_TAKE_DLL 7'd48
`define MW_LSTEP_DLL_LO 7'd49
`define MW_LSTEP_DLL_HI 7'd50
`define MW_LSTEP_DLL_SPLIT 7'd51
`define MW_LSTEP_BITSYNC 7'd52
`define MW_LSTEP_BLOCK_SI 7'd53
`define MW_LSTEP_BLOCK_SQ 7'd54
`define MW_LSTEP_BLOCK_TAKE 7'd55
`define MW_LSTEP_BLOCK_SUM 7'd56
`define MW_LSTEP_BLOCK_END 7'd57
`define MW_LSTEP_EST_NUM 7'd58
`define MW_LSTEP_EST_DEN 7'd59
`define MW_LSTEP_WAIT_AID 7'd60
`define MW_LSTEP_WORD_SUM 7'd61
`define MW_LSTEP_WORD_CODE 7'd62
`define MW_LSTEP_WAIT_CN0 7'd63
`define MW_LSTEP_CN0_TABLE 7'd64
`define MW_LSTEP_FINISH 7'd65

`endif
