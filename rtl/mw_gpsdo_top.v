`include "mw_defs.vh"

module mw_gpsdo_top (
    input wire clk,
    input wire rst_n,

    input wire       s_sample_valid,
    input wire [1:0] s_sample_data,

    input  wire                  s_apb_psel,
    input  wire                  s_apb_penable,
    input  wire                  s_apb_pwrite,
    input  wire [`MW_APB_AW-1:0] s_apb_paddr,
    input  wire [          31:0] s_apb_pwdata,
    output wire [          31:0] s_apb_prdata,
    output wire                  s_apb_pready,
    output wire                  s_apb_pslverr,

    output wire irq,

    output wire m_spi_sclk,
    output wire m_spi_mosi,
    output wire m_spi_cs_n,

    output wire pps
);

  // samples and time
  wire                            smp_valid;
  wire [                     1:0] smp_data;
  wire [          `MW_TICK_W-1:0] tick;
  wire                            cadence_evt;
  wire                            epoch_stb;
  wire                            epoch_empty;
  wire                            target_drop_evt;
  wire [                    31:0] epoch_count;

  // run control and shadow registers
  wire                            run_req;
  wire                            shadow_stb;
  wire [          `MW_TICK_W-1:0] start_tick;
  wire                            running;
  wire                            run_err_evt;
  wire [     `MW_PERIOD_MS_W-1:0] shd_period_ms;
  wire [            `MW_PS_W-1:0] shd_cable_ps;
  wire [            `MW_PS_W-1:0] shd_user_ps;
  wire [         `MW_WIDTH_W-1:0] shd_width;
  wire [          `MW_STEP_W-1:0] shd_step;
  wire                            shd_step_arm;
  wire                            step_evt;
  wire [     `MW_PERIOD_MS_W-1:0] act_period_ms;
  wire [         `MW_WIDTH_W-1:0] act_width;
  wire                            tstep_stb;
  wire [          `MW_STEP_W-1:0] tstep_ticks;

  // pulse
  wire                            target_valid;
  wire [          `MW_TICK_W-1:0] target_tick;
  wire [         `MW_TFRAC_W-1:0] target_frac;
  wire                            clamp_evt;
  wire                            edge_stb;
  wire                            corr_evt;
  wire [       `MW_CORR_PS_W-1:0] corr_ps;
  wire [          `MW_TICK_W-1:0] edge_tick;
  wire                            late_evt;
  wire [                    31:0] pps_count;

  // dac port
  wire [       `MW_SPI_DIV_W-1:0] cfg_spi_div;
  wire [       `MW_SPI_CMD_W-1:0] cfg_spi_cmd;
  wire                            dac_valid;
  wire [           `MW_DAC_W-1:0] dac_word;
  wire                            spi_frame_start;
  wire [           `MW_DAC_W-1:0] spi_frame_word;
  wire                            spi_frame_done;
  wire                            spi_busy;

  // disciplining loop
  wire [         `MW_STEER_W-1:0] shd_steer;
  wire [          `MW_GAIN_W-1:0] shd_kp;
  wire [          `MW_GAIN_W-1:0] shd_ki;
  wire [         `MW_SHIFT_W-1:0] shd_avg_shift;
  wire [         `MW_SHIFT_W-1:0] shd_rate_shift;
  wire [         `MW_SHIFT_W-1:0] shd_drift_shift;
  wire [          `MW_BIAS_W-1:0] shd_preset;
  wire                            shd_preset_arm;
  wire                            preset_evt;
  wire [           `MW_DAC_W-1:0] cfg_dac_center;
  wire [           `MW_DAC_W-1:0] cfg_dac_min;
  wire [           `MW_DAC_W-1:0] cfg_dac_max;
  wire [          `MW_GAIN_W-1:0] cfg_aid_gain;
  wire [           `MW_DAC_W-1:0] cfg_aid_ref;
  wire [        `MW_HOLD_N_W-1:0] cfg_hold_n;
  wire                            aid_valid;
  wire [           `MW_NCO_W-1:0] carr_aid;
  wire [           `MW_NCO_W-1:0] code_aid;
  wire [       `MW_AID_REM_W-1:0] code_aid_rem;
  wire                            disc_done;
  wire [          `MW_BIAS_W-1:0] disc_bias;
  wire [          `MW_RATE_W-1:0] disc_rate;
  wire                            holdover;
  wire [          `MW_BIAS_W-1:0] stat_integ;
  wire [          `MW_RATE_W-1:0] stat_drift;
  wire [          `MW_BIAS_W-1:0] stat_bavg;
  wire [           `MW_DAC_W-1:0] stat_dac_word;
  wire                            sat_hi;
  wire                            sat_lo;
  wire                            sat_evt;
  wire                            holdover_evt;

  // time solution
  wire                            shd_single;
  wire [            `MW_CH_W-1:0] shd_single_ch;
  wire [        `MW_THRESH_W-1:0] cfg_median_thresh;
  wire [        `MW_THRESH_W-1:0] cfg_slew_limit;
  wire [`MW_NCH*`MW_WEIGHT_W-1:0] ch_weight;
  wire                            pred_wr;
  wire [            `MW_CH_W-1:0] pred_ch;
  wire [    `MW_PRED_FIELD_W-1:0] pred_field;
  wire [                    31:0] pred_wdata;
  wire                            pred_commit;
  wire [            `MW_CH_W-1:0] pred_commit_ch;
  wire [            `MW_CH_W-1:0] pred_rd_ch;
  wire [    `MW_PRED_FIELD_W-1:0] pred_rd_field;
  wire [                    31:0] pred_rdata;
  wire [             `MW_NCH-1:0] pred_committed;
  wire                            sol_done;
  wire                            sol_valid;
  wire [          `MW_BIAS_W-1:0] sol_bias;
  wire [          `MW_BIAS_W-1:0] sol_raw_bias;
  wire [          `MW_BIAS_W-1:0] sol_toffs;
  wire [             `MW_NCH-1:0] sol_used;
  wire [            `MW_CH_W-1:0] sol_count;
  wire [          `MW_TICK_W-1:0] sol_tick;
  wire [            `MW_CH_W-1:0] res_rd_ch;
  wire [          `MW_BIAS_W-1:0] res_rd_data;
  wire [                     2:0] res_rd_status;

  // epoch latch
  wire                            latch_done;
  wire [          `MW_TICK_W-1:0] meas_tick;
  wire [            `MW_CH_W-1:0] meas_sel;
  wire                            meas_valid;
  wire [           `MW_GEN_W-1:0] meas_gen;
  wire [          `MW_CHIP_W-1:0] meas_chip;
  wire [           `MW_NCO_W-1:0] meas_frac;
  wire [          `MW_TICK_W-1:0] meas_tx_tick;
  wire [      `MW_CARR_CYC_W-1:0] meas_carr_cyc;
  wire [           `MW_NCO_W-1:0] meas_carr_phase;
  wire                            meas_txc;

  // dumps and loop updates
  wire [             `MW_NCH-1:0] dump_pending;
  wire [            `MW_CH_W-1:0] dump_sel;
  wire                            dump_ack;
  wire [           `MW_ACC_W-1:0] dump_ie;
  wire [           `MW_ACC_W-1:0] dump_qe;
  wire [           `MW_ACC_W-1:0] dump_ip;
  wire [           `MW_ACC_W-1:0] dump_qp;
  wire [           `MW_ACC_W-1:0] dump_il;
  wire [           `MW_ACC_W-1:0] dump_ql;
  wire [          `MW_TICK_W-1:0] dump_tx_tick;
  wire [           `MW_GEN_W-1:0] dump_gen;
  wire                            dump_first;
  wire [           `MW_NCO_W-1:0] dump_init_carr;
  wire [           `MW_NCO_W-1:0] dump_init_code;
  wire                            upd_valid;
  wire [            `MW_CH_W-1:0] upd_ch;
  wire [           `MW_GEN_W-1:0] upd_gen;
  wire [           `MW_NCO_W-1:0] upd_carr;
  wire [           `MW_NCO_W-1:0] upd_code;

  // loop engine configuration and status
  wire [          `MW_GAIN_W-1:0] cfg_pll_k1;
  wire [          `MW_GAIN_W-1:0] cfg_pll_k2;
  wire [          `MW_GAIN_W-1:0] cfg_pll_k3;
  wire [          `MW_GAIN_W-1:0] cfg_fll_k1;
  wire [          `MW_GAIN_W-1:0] cfg_fll_k2;
  wire [          `MW_GAIN_W-1:0] cfg_dll_k;
  wire [                    31:0] cfg_lock;
  wire [                    31:0] cfg_cn0;
  wire [             `MW_NCH-1:0] cfg_nav_raw;
  wire [             `MW_NCH-1:0] ch_lock;
  wire [             `MW_NCH-1:0] ch_fll;
  wire [             `MW_NCH-1:0] ch_bitsync;
  wire [   `MW_NCH*`MW_CN0_W-1:0] ch_cn0;
  wire [             `MW_NCH-1:0] lock_lost_evt;

  // records and dump fifo
  wire                            rec_valid;
  wire                            rec_first;
  wire [                    31:0] rec_data;
  wire                            pop;
  wire                            pop_empty;
  wire [                    31:0] pop_data;
  wire [    `MW_FIFO_LEVEL_W-1:0] cfg_fifo_thresh;
  wire [    `MW_FIFO_LEVEL_W-1:0] fifo_level;
  wire [                    31:0] fifo_drop_count;
  wire                            fifo_drop_evt;
  wire                            fifo_avail_evt;

  // channel control, starts and code ram
  wire [             `MW_NCH-1:0] ch_enable;
  wire                            start_valid;
  wire [            `MW_CH_W-1:0] start_ch;
  wire [           `MW_NCO_W-1:0] start_carr;
  wire [           `MW_NCO_W-1:0] start_code;
  wire [          `MW_CHIP_W-1:0] start_chip;
  wire [           `MW_NCO_W-1:0] start_frac;
  wire [          `MW_TICK_W-1:0] start_tx_tick;
  wire [          `MW_TICK_W-1:0] start_at_tick;
  wire                            txc_valid;
  wire [            `MW_CH_W-1:0] txc_ch;
  wire [           `MW_GEN_W-1:0] txc_gen;
  wire [          `MW_STEP_W-1:0] txc_ticks;
  wire                            code_wr;
  wire                            code_rd;
  wire [         `MW_CODE_AW-1:0] code_addr;
  wire [                    31:0] code_wdata;
  wire                            code_rvalid;
  wire [                    31:0] code_rdata;
  wire [             `MW_NCH-1:0] ch_running;
  wire [             `MW_NCH-1:0] ch_lagged;
  wire [   `MW_NCH*`MW_GEN_W-1:0] ch_gen;
  wire [             `MW_NCH-1:0] start_err_evt;
  wire [             `MW_NCH-1:0] deadline_evt;
  wire [             `MW_NCH-1:0] overrun_evt;
  wire [             `MW_NCH-1:0] ho_drop_evt;
  wire [             `MW_NCH-1:0] txc_refuse_evt;

  // acquisition
  wire                            acq_start;
  wire                            acq_abort;
  wire [            `MW_CH_W-1:0] cfg_acq_ch;
  wire [     `MW_ACQ_SCALE_W-1:0] cfg_acq_scale;
  wire [   `MW_ACQ_ATTEMPT_W-1:0] cfg_acq_attempts;
  wire                            cfg_acq_handover;
  wire [           `MW_NCO_W-1:0] cfg_acq_if;
  wire [           `MW_NCO_W-1:0] cfg_acq_dopp;
  wire [    `MW_ACQ_THRESH_W-1:0] cfg_acq_ratio;
  wire [    `MW_ACQ_THRESH_W-1:0] cfg_acq_dwell;
  wire                            acq_code_rd;
  wire [         `MW_CODE_AW-1:0] acq_code_addr;
  wire                            acq_code_rvalid;
  wire [                    31:0] acq_code_rdata;
  wire                            ho_valid;
  wire [            `MW_CH_W-1:0] ho_ch;
  wire [           `MW_NCO_W-1:0] ho_carr;
  wire [           `MW_NCO_W-1:0] ho_code;
  wire [          `MW_CHIP_W-1:0] ho_chip;
  wire [           `MW_NCO_W-1:0] ho_frac;
  wire [          `MW_TICK_W-1:0] ho_tx_tick;
  wire [          `MW_TICK_W-1:0] ho_tick;
  wire                            acq_done_evt;
  wire [             `MW_NCH-1:0] acq_ho_drop_evt;
  wire                            acq_stat_busy;
  wire                            acq_stat_done;
  wire                            acq_stat_detected;
  wire                            acq_stat_aborted;
  wire                            acq_stat_handover;
  wire                            acq_stat_refused;
  wire                            acq_stat_ho_drop;
  wire [   `MW_ACQ_ATTEMPT_W-1:0] acq_stat_attempts;
  wire [     `MW_ACQ_STATE_W-1:0] acq_stat_state;
  wire [      `MW_ACQ_CELL_W-1:0] acq_res_peak;
  wire [      `MW_ACQ_CELL_W-1:0] acq_res_second;
  wire [     `MW_ACQ_PHASE_W-1:0] acq_res_peak_phase;
  wire [       `MW_ACQ_BIN_W-1:0] acq_res_peak_bin;
  wire [     `MW_ACQ_NOISE_W-1:0] acq_res_noise;
  wire [      `MW_ACQ_CELL_W-1:0] acq_res_dwell_peak;
  wire [     `MW_ACQ_PHASE_W-1:0] acq_res_dwell_phase;
  wire [      `MW_ACQ_DBIN_W-1:0] acq_res_dwell_bin;
  wire [          `MW_TICK_W-1:0] acq_res_capt_tick;
  wire [     `MW_ACQ_COUNT_W-1:0] acq_res_clocks;

  mw_timebase u_timebase (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_sample_valid(s_sample_valid),
      .s_sample_data (s_sample_data),
      .smp_valid     (smp_valid),
      .smp_data      (smp_data),
      .tick          (tick),
      .cadence_evt   (cadence_evt),
      .run_req       (run_req),
      .start_tick    (start_tick),
      .running       (running),
      .run_err_evt   (run_err_evt),
      .shd_period_ms (shd_period_ms),
      .shd_cable_ps  (shd_cable_ps),
      .shd_user_ps   (shd_user_ps),
      .shd_width     (shd_width),
      .shd_step      (shd_step),
      .shd_step_arm  (shd_step_arm),
      .step_evt      (step_evt),
      .act_period_ms (act_period_ms),
      .act_width     (act_width),
      .epoch_stb     (epoch_stb),
      .epoch_empty   (epoch_empty),
      .epoch_count   (epoch_count),
      .disc_done     (disc_done),
      .disc_bias     (disc_bias),
      .disc_rate     (disc_rate),
      .disc_holdover (holdover),
      .edge_stb      (edge_stb),
      .m_target_valid(target_valid),
      .m_target_tick (target_tick),
      .m_target_frac (target_frac),
      .clamp_evt     (clamp_evt),
      .drop_evt      (target_drop_evt),
      .tstep_stb     (tstep_stb),
      .tstep_ticks   (tstep_ticks)
  );

  mw_pps u_pps (
      .clk           (clk),
      .rst_n         (rst_n),
      .tick          (tick),
      .s_target_valid(target_valid),
      .s_target_tick (target_tick),
      .s_target_frac (target_frac),
      .act_width     (act_width),
      .act_period_ms (act_period_ms),
      .pps           (pps),
      .edge_stb      (edge_stb),
      .corr_evt      (corr_evt),
      .corr_ps       (corr_ps),
      .edge_tick     (edge_tick),
      .late_evt      (late_evt),
      .pps_count     (pps_count)
  );

  mw_dac_spi u_dac_spi (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg_div    (cfg_spi_div),
      .cfg_cmd    (cfg_spi_cmd),
      .s_dac_valid(dac_valid),
      .s_dac_word (dac_word),
      .m_spi_sclk (m_spi_sclk),
      .m_spi_mosi (m_spi_mosi),
      .m_spi_cs_n (m_spi_cs_n),
      .frame_start(spi_frame_start),
      .frame_word (spi_frame_word),
      .frame_done (spi_frame_done),
      .busy       (spi_busy)
  );

  mw_track_bank u_track_bank (
      .clk              (clk),
      .rst_n            (rst_n),
      .smp_valid        (smp_valid),
      .smp_data         (smp_data),
      .tick             (tick),
      .epoch_stb        (epoch_stb),
      .tstep_stb        (tstep_stb),
      .tstep_ticks      (tstep_ticks),
      .ch_enable        (ch_enable),
      .s_start_valid    (start_valid),
      .s_start_ch       (start_ch),
      .s_start_carr     (start_carr),
      .s_start_code     (start_code),
      .s_start_chip     (start_chip),
      .s_start_frac     (start_frac),
      .s_start_tx_tick  (start_tx_tick),
      .s_start_tick     (start_at_tick),
      .s_ho_valid       (ho_valid),
      .s_ho_ch          (ho_ch),
      .s_ho_carr        (ho_carr),
      .s_ho_code        (ho_code),
      .s_ho_chip        (ho_chip),
      .s_ho_frac        (ho_frac),
      .s_ho_tx_tick     (ho_tx_tick),
      .s_ho_tick        (ho_tick),
      .ho_drop_evt      (ho_drop_evt),
      .s_txc_valid      (txc_valid),
      .s_txc_ch         (txc_ch),
      .s_txc_gen        (txc_gen),
      .s_txc_ticks      (txc_ticks),
      .txc_refuse_evt   (txc_refuse_evt),
      .aid_valid        (aid_valid),
      .carr_aid         (carr_aid),
      .code_aid         (code_aid),
      .code_aid_rem     (code_aid_rem),
      .s_code_wr        (code_wr),
      .s_code_rd        (code_rd),
      .s_code_addr      (code_addr),
      .s_code_wdata     (code_wdata),
      .s_code_rvalid    (code_rvalid),
      .s_code_rdata     (code_rdata),
      .s_acq_rd         (acq_code_rd),
      .s_acq_addr       (acq_code_addr),
      .s_acq_rvalid     (acq_code_rvalid),
      .s_acq_rdata      (acq_code_rdata),
      .dump_pending     (dump_pending),
      .s_dump_sel       (dump_sel),
      .s_dump_ack       (dump_ack),
      .s_dump_ie        (dump_ie),
      .s_dump_qe        (dump_qe),
      .s_dump_ip        (dump_ip),
      .s_dump_qp        (dump_qp),
      .s_dump_il        (dump_il),
      .s_dump_ql        (dump_ql),
      .s_dump_tx_tick   (dump_tx_tick),
      .s_dump_gen       (dump_gen),
      .s_dump_first     (dump_first),
      .s_dump_init_carr (dump_init_carr),
      .s_dump_init_code (dump_init_code),
      .s_upd_valid      (upd_valid),
      .s_upd_ch         (upd_ch),
      .s_upd_gen        (upd_gen),
      .s_upd_carr       (upd_carr),
      .s_upd_code       (upd_code),
      .latch_done       (latch_done),
      .meas_tick        (meas_tick),
      .s_meas_sel       (meas_sel),
      .s_meas_valid     (meas_valid),
      .s_meas_gen       (meas_gen),
      .s_meas_chip      (meas_chip),
      .s_meas_frac      (meas_frac),
      .s_meas_tx_tick   (meas_tx_tick),
      .s_meas_carr_cyc  (meas_carr_cyc),
      .s_meas_carr_phase(meas_carr_phase),
      .s_meas_txc       (meas_txc),
      .ch_running       (ch_running),
      .ch_lagged        (ch_lagged),
      .ch_gen           (ch_gen),
      .start_err_evt    (start_err_evt),
      .deadline_evt     (deadline_evt),
      .overrun_evt      (overrun_evt)
  );

  mw_acq u_acq (
      .clk             (clk),
      .rst_n           (rst_n),
      .smp_valid       (smp_valid),
      .smp_data        (smp_data),
      .tick            (tick),
      .tstep_stb       (tstep_stb),
      .tstep_ticks     (tstep_ticks),
      .aid_valid       (aid_valid),
      .carr_aid        (carr_aid),
      .code_aid        (code_aid),
      .acq_start       (acq_start),
      .acq_abort       (acq_abort),
      .cfg_ch          (cfg_acq_ch),
      .cfg_scale       (cfg_acq_scale),
      .cfg_attempts    (cfg_acq_attempts),
      .cfg_handover    (cfg_acq_handover),
      .cfg_if          (cfg_acq_if),
      .cfg_dopp        (cfg_acq_dopp),
      .cfg_ratio       (cfg_acq_ratio),
      .cfg_dwell       (cfg_acq_dwell),
      .ch_enable       (ch_enable),
      .host_start_valid(start_valid),
      .host_start_ch   (start_ch),
      .host_code_wr    (code_wr),
      .host_code_addr  (code_addr),
      .m_code_rd       (acq_code_rd),
      .m_code_addr     (acq_code_addr),
      .m_code_rvalid   (acq_code_rvalid),
      .m_code_rdata    (acq_code_rdata),
      .m_ho_valid      (ho_valid),
      .m_ho_ch         (ho_ch),
      .m_ho_carr       (ho_carr),
      .m_ho_code       (ho_code),
      .m_ho_chip       (ho_chip),
      .m_ho_frac       (ho_frac),
      .m_ho_tx_tick    (ho_tx_tick),
      .m_ho_tick       (ho_tick),
      .ho_drop_evt     (acq_ho_drop_evt),
      .done_evt        (acq_done_evt),
      .stat_busy       (acq_stat_busy),
      .stat_done       (acq_stat_done),
      .stat_detected   (acq_stat_detected),
      .stat_aborted    (acq_stat_aborted),
      .stat_handover   (acq_stat_handover),
      .stat_refused    (acq_stat_refused),
      .stat_ho_drop    (acq_stat_ho_drop),
      .stat_attempts   (acq_stat_attempts),
      .stat_state      (acq_stat_state),
      .res_peak        (acq_res_peak),
      .res_second      (acq_res_second),
      .res_peak_phase  (acq_res_peak_phase),
      .res_peak_bin    (acq_res_peak_bin),
      .res_noise       (acq_res_noise),
      .res_dwell_peak  (acq_res_dwell_peak),
      .res_dwell_phase (acq_res_dwell_phase),
      .res_dwell_bin   (acq_res_dwell_bin),
      .res_capt_tick   (acq_res_capt_tick),
      .res_clocks      (acq_res_clocks)
  );

  mw_loop_engine u_loop_engine (
      .clk             (clk),
      .rst_n           (rst_n),
      .dump_pending    (dump_pending),
      .m_dump_sel      (dump_sel),
      .m_dump_ack      (dump_ack),
      .m_dump_ie       (dump_ie),
      .m_dump_qe       (dump_qe),
      .m_dump_ip       (dump_ip),
      .m_dump_qp       (dump_qp),
      .m_dump_il       (dump_il),
      .m_dump_ql       (dump_ql),
      .m_dump_tx_tick  (dump_tx_tick),
      .m_dump_gen      (dump_gen),
      .m_dump_first    (dump_first),
      .m_dump_init_carr(dump_init_carr),
      .m_dump_init_code(dump_init_code),
      .m_upd_valid     (upd_valid),
      .m_upd_ch        (upd_ch),
      .m_upd_gen       (upd_gen),
      .m_upd_carr      (upd_carr),
      .m_upd_code      (upd_code),
      .ch_gen          (ch_gen),
      .cfg_pll_k1      (cfg_pll_k1),
      .cfg_pll_k2      (cfg_pll_k2),
      .cfg_pll_k3      (cfg_pll_k3),
      .cfg_fll_k1      (cfg_fll_k1),
      .cfg_fll_k2      (cfg_fll_k2),
      .cfg_dll_k       (cfg_dll_k),
      .cfg_lock        (cfg_lock),
      .cfg_cn0         (cfg_cn0),
      .cfg_nav_raw     (cfg_nav_raw),
      .m_rec_valid     (rec_valid),
      .m_rec_first     (rec_first),
      .m_rec_data      (rec_data),
      .ch_lock         (ch_lock),
      .ch_fll          (ch_fll),
      .ch_bitsync      (ch_bitsync),
      .ch_cn0          (ch_cn0),
      .lock_lost_evt   (lock_lost_evt)
  );

  mw_time_solution u_time_solution (
      .clk              (clk),
      .rst_n            (rst_n),
      .edge_stb         (shadow_stb),
      .tstep_stb        (tstep_stb),
      .tstep_ticks      (tstep_ticks),
      .latch_done       (latch_done),
      .meas_tick        (meas_tick),
      .m_meas_sel       (meas_sel),
      .m_meas_valid     (meas_valid),
      .m_meas_gen       (meas_gen),
      .m_meas_chip      (meas_chip),
      .m_meas_frac      (meas_frac),
      .m_meas_tx_tick   (meas_tx_tick),
      .m_meas_carr_cyc  (meas_carr_cyc),
      .m_meas_carr_phase(meas_carr_phase),
      .m_meas_txc       (meas_txc),
      .ch_enable        (ch_enable),
      .ch_lock          (ch_lock),
      .ch_gen           (ch_gen),
      .ch_weight        (ch_weight),
      .shd_single       (shd_single),
      .shd_single_ch    (shd_single_ch),
      .cfg_median_thresh(cfg_median_thresh),
      .cfg_slew_limit   (cfg_slew_limit),
      .holdover         (holdover),
      .s_pred_wr        (pred_wr),
      .s_pred_ch        (pred_ch),
      .s_pred_field     (pred_field),
      .s_pred_wdata     (pred_wdata),
      .s_pred_commit    (pred_commit),
      .s_pred_commit_ch (pred_commit_ch),
      .s_pred_rd_ch     (pred_rd_ch),
      .s_pred_rd_field  (pred_rd_field),
      .s_pred_rdata     (pred_rdata),
      .pred_committed   (pred_committed),
      .sol_done         (sol_done),
      .sol_valid        (sol_valid),
      .sol_bias         (sol_bias),
      .sol_raw_bias     (sol_raw_bias),
      .sol_toffs        (sol_toffs),
      .sol_used         (sol_used),
      .sol_count        (sol_count),
      .sol_tick         (sol_tick),
      .res_rd_ch        (res_rd_ch),
      .res_rd_data      (res_rd_data),
      .res_rd_status    (res_rd_status)
  );

  mw_discipline u_discipline (
      .clk            (clk),
      .rst_n          (rst_n),
      .edge_stb       (shadow_stb),
      .tstep_stb      (tstep_stb),
      .tstep_ticks    (tstep_ticks),
      .act_period_ms  (act_period_ms),
      .sol_done       (sol_done),
      .sol_valid      (sol_valid),
      .sol_bias       (sol_bias),
      .sol_toffs      (sol_toffs),
      .shd_steer      (shd_steer),
      .shd_kp         (shd_kp),
      .shd_ki         (shd_ki),
      .shd_avg_shift  (shd_avg_shift),
      .shd_rate_shift (shd_rate_shift),
      .shd_drift_shift(shd_drift_shift),
      .shd_preset     (shd_preset),
      .shd_preset_arm (shd_preset_arm),
      .preset_evt     (preset_evt),
      .cfg_dac_center (cfg_dac_center),
      .cfg_dac_min    (cfg_dac_min),
      .cfg_dac_max    (cfg_dac_max),
      .cfg_aid_gain   (cfg_aid_gain),
      .cfg_aid_ref    (cfg_aid_ref),
      .cfg_hold_n     (cfg_hold_n),
      .m_dac_valid    (dac_valid),
      .m_dac_word     (dac_word),
      .spi_frame_start(spi_frame_start),
      .spi_frame_word (spi_frame_word),
      .spi_frame_done (spi_frame_done),
      .aid_valid      (aid_valid),
      .carr_aid       (carr_aid),
      .code_aid       (code_aid),
      .code_aid_rem   (code_aid_rem),
      .disc_done      (disc_done),
      .disc_bias      (disc_bias),
      .disc_rate      (disc_rate),
      .holdover       (holdover),
      .stat_integ     (stat_integ),
      .stat_drift     (stat_drift),
      .stat_bavg      (stat_bavg),
      .stat_dac_word  (stat_dac_word),
      .sat_hi         (sat_hi),
      .sat_lo         (sat_lo),
      .sat_evt        (sat_evt),
      .holdover_evt   (holdover_evt)
  );

  mw_dump_fifo u_dump_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_rec_valid(rec_valid),
      .s_rec_first(rec_first),
      .s_rec_data (rec_data),
      .s_pop      (pop),
      .s_pop_empty(pop_empty),
      .s_pop_data (pop_data),
      .cfg_thresh (cfg_fifo_thresh),
      .level      (fifo_level),
      .drop_count (fifo_drop_count),
      .drop_evt   (fifo_drop_evt),
      .avail_evt  (fifo_avail_evt)
  );

  mw_regs u_regs (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_apb_psel         (s_apb_psel),
      .s_apb_penable      (s_apb_penable),
      .s_apb_pwrite       (s_apb_pwrite),
      .s_apb_paddr        (s_apb_paddr),
      .s_apb_pwdata       (s_apb_pwdata),
      .s_apb_prdata       (s_apb_prdata),
      .s_apb_pready       (s_apb_pready),
      .s_apb_pslverr      (s_apb_pslverr),
      .irq                (irq),
      .tick               (tick),
      .cadence_evt        (cadence_evt),
      .run_req            (run_req),
      .shadow_stb         (shadow_stb),
      .start_tick         (start_tick),
      .running            (running),
      .run_err_evt        (run_err_evt),
      .shd_period_ms      (shd_period_ms),
      .shd_cable_ps       (shd_cable_ps),
      .shd_user_ps        (shd_user_ps),
      .shd_width          (shd_width),
      .shd_step           (shd_step),
      .shd_step_arm       (shd_step_arm),
      .step_evt           (step_evt),
      .tstep_stb          (tstep_stb),
      .act_period_ms      (act_period_ms),
      .epoch_count        (epoch_count),
      .epoch_stb          (epoch_stb),
      .epoch_empty        (epoch_empty),
      .target_drop_evt    (target_drop_evt),
      .target_valid       (target_valid),
      .clamp_evt          (clamp_evt),
      .edge_stb           (edge_stb),
      .corr_evt           (corr_evt),
      .corr_ps            (corr_ps),
      .edge_tick          (edge_tick),
      .late_evt           (late_evt),
      .pps_count          (pps_count),
      .cfg_spi_div        (cfg_spi_div),
      .cfg_spi_cmd        (cfg_spi_cmd),
      .spi_busy           (spi_busy),
      .shd_steer          (shd_steer),
      .shd_kp             (shd_kp),
      .shd_ki             (shd_ki),
      .shd_avg_shift      (shd_avg_shift),
      .shd_rate_shift     (shd_rate_shift),
      .shd_drift_shift    (shd_drift_shift),
      .shd_preset         (shd_preset),
      .shd_preset_arm     (shd_preset_arm),
      .preset_evt         (preset_evt),
      .cfg_dac_center     (cfg_dac_center),
      .cfg_dac_min        (cfg_dac_min),
      .cfg_dac_max        (cfg_dac_max),
      .cfg_aid_gain       (cfg_aid_gain),
      .cfg_aid_ref        (cfg_aid_ref),
      .cfg_hold_n         (cfg_hold_n),
      .holdover           (holdover),
      .disc_rate          (disc_rate),
      .stat_integ         (stat_integ),
      .stat_drift         (stat_drift),
      .stat_bavg          (stat_bavg),
      .stat_dac_word      (stat_dac_word),
      .sat_hi             (sat_hi),
      .sat_lo             (sat_lo),
      .sat_evt            (sat_evt),
      .holdover_evt       (holdover_evt),
      .carr_aid           (carr_aid),
      .code_aid           (code_aid),
      .shd_single         (shd_single),
      .shd_single_ch      (shd_single_ch),
      .cfg_median_thresh  (cfg_median_thresh),
      .cfg_slew_limit     (cfg_slew_limit),
      .ch_weight          (ch_weight),
      .m_pred_wr          (pred_wr),
      .m_pred_ch          (pred_ch),
      .m_pred_field       (pred_field),
      .m_pred_wdata       (pred_wdata),
      .m_pred_commit      (pred_commit),
      .m_pred_commit_ch   (pred_commit_ch),
      .m_pred_rd_ch       (pred_rd_ch),
      .m_pred_rd_field    (pred_rd_field),
      .m_pred_rdata       (pred_rdata),
      .pred_committed     (pred_committed),
      .sol_done           (sol_done),
      .sol_valid          (sol_valid),
      .sol_bias           (sol_bias),
      .sol_raw_bias       (sol_raw_bias),
      .sol_toffs          (sol_toffs),
      .sol_used           (sol_used),
      .sol_count          (sol_count),
      .sol_tick           (sol_tick),
      .res_rd_ch          (res_rd_ch),
      .res_rd_data        (res_rd_data),
      .res_rd_status      (res_rd_status),
      .cfg_pll_k1         (cfg_pll_k1),
      .cfg_pll_k2         (cfg_pll_k2),
      .cfg_pll_k3         (cfg_pll_k3),
      .cfg_fll_k1         (cfg_fll_k1),
      .cfg_fll_k2         (cfg_fll_k2),
      .cfg_dll_k          (cfg_dll_k),
      .cfg_lock           (cfg_lock),
      .cfg_cn0            (cfg_cn0),
      .cfg_nav_raw        (cfg_nav_raw),
      .ch_lock            (ch_lock),
      .ch_fll             (ch_fll),
      .ch_bitsync         (ch_bitsync),
      .ch_cn0             (ch_cn0),
      .lock_lost_evt      (lock_lost_evt),
      .m_pop              (pop),
      .m_pop_empty        (pop_empty),
      .m_pop_data         (pop_data),
      .cfg_fifo_thresh    (cfg_fifo_thresh),
      .fifo_level         (fifo_level),
      .fifo_drop_count    (fifo_drop_count),
      .fifo_drop_evt      (fifo_drop_evt),
      .fifo_avail_evt     (fifo_avail_evt),
      .ch_enable          (ch_enable),
      .m_start_valid      (start_valid),
      .m_start_ch         (start_ch),
      .m_start_carr       (start_carr),
      .m_start_code       (start_code),
      .m_start_chip       (start_chip),
      .m_start_frac       (start_frac),
      .m_start_tx_tick    (start_tx_tick),
      .m_start_tick       (start_at_tick),
      .m_txc_valid        (txc_valid),
      .m_txc_ch           (txc_ch),
      .m_txc_gen          (txc_gen),
      .m_txc_ticks        (txc_ticks),
      .m_code_wr          (code_wr),
      .m_code_rd          (code_rd),
      .m_code_addr        (code_addr),
      .m_code_wdata       (code_wdata),
      .m_code_rvalid      (code_rvalid),
      .m_code_rdata       (code_rdata),
      .ch_running         (ch_running),
      .ch_lagged          (ch_lagged),
      .ch_gen             (ch_gen),
      .start_err_evt      (start_err_evt),
      .deadline_evt       (deadline_evt),
      .overrun_evt        (overrun_evt),
      .ho_drop_evt        (ho_drop_evt),
      .txc_refuse_evt     (txc_refuse_evt),
      .acq_start          (acq_start),
      .acq_abort          (acq_abort),
      .cfg_acq_ch         (cfg_acq_ch),
      .cfg_acq_scale      (cfg_acq_scale),
      .cfg_acq_attempts   (cfg_acq_attempts),
      .cfg_acq_handover   (cfg_acq_handover),
      .cfg_acq_if         (cfg_acq_if),
      .cfg_acq_dopp       (cfg_acq_dopp),
      .cfg_acq_ratio      (cfg_acq_ratio),
      .cfg_acq_dwell      (cfg_acq_dwell),
      .acq_done_evt       (acq_done_evt),
      .acq_ho_drop_evt    (acq_ho_drop_evt),
      .acq_stat_busy      (acq_stat_busy),
      .acq_stat_done      (acq_stat_done),
      .acq_stat_detected  (acq_stat_detected),
      .acq_stat_aborted   (acq_stat_aborted),
      .acq_stat_handover  (acq_stat_handover),
      .acq_stat_refused   (acq_stat_refused),
      .acq_stat_ho_drop   (acq_stat_ho_drop),
      .acq_stat_attempts  (acq_stat_attempts),
      .acq_stat_state     (acq_stat_state),
      .acq_res_peak       (acq_res_peak),
      .acq_res_second     (acq_res_second),
      .acq_res_peak_phase (acq_res_peak_phase),
      .acq_res_peak_bin   (acq_res_peak_bin),
      .acq_res_noise      (acq_res_noise),
      .acq_res_dwell_peak (acq_res_dwell_peak),
      .acq_res_dwell_phase(acq_res_dwell_phase),
      .acq_res_dwell_bin  (acq_res_dwell_bin),
      .acq_res_capt_tick  (acq_res_capt_tick),
      .acq_res_clocks     (acq_res_clocks),
      .acq_ho_carr        (ho_carr),
      .acq_ho_code        (ho_code),
      .acq_ho_chip        (ho_chip),
      .acq_ho_frac        (ho_frac),
      .acq_ho_tx_tick     (ho_tx_tick),
      .acq_ho_tick        (ho_tick)
  );

endmodule
