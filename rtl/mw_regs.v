`include "mw_defs.vh"

module mw_regs (
    input wire clk,
    input wire rst_n,

    input  wire                  s_apb_psel,
    input  wire                  s_apb_penable,
    input  wire                  s_apb_pwrite,
    input  wire [`MW_APB_AW-1:0] s_apb_paddr,
    input  wire [          31:0] s_apb_pwdata,
    output wire [          31:0] s_apb_prdata,
    output wire                  s_apb_pready,
    output wire                  s_apb_pslverr,
    output wire                  irq,

    input wire [`MW_TICK_W-1:0] tick,

    input  wire                       cadence_evt,
    output wire                       run_req,
    output wire                       shadow_stb,
    output wire [     `MW_TICK_W-1:0] start_tick,
    input  wire                       running,
    input  wire                       run_err_evt,
    output wire [`MW_PERIOD_MS_W-1:0] shd_period_ms,
    output wire [       `MW_PS_W-1:0] shd_cable_ps,
    output wire [       `MW_PS_W-1:0] shd_user_ps,
    output wire [    `MW_WIDTH_W-1:0] shd_width,
    output wire [     `MW_STEP_W-1:0] shd_step,
    output wire                       shd_step_arm,
    input  wire                       step_evt,
    input  wire                       tstep_stb,
    input  wire [`MW_PERIOD_MS_W-1:0] act_period_ms,
    input  wire [               31:0] epoch_count,
    input  wire                       epoch_stb,
    input  wire                       epoch_empty,
    input  wire                       target_valid,
    input  wire                       clamp_evt,
    input  wire                       target_drop_evt,

    input wire                     edge_stb,
    input wire                     corr_evt,
    input wire [`MW_CORR_PS_W-1:0] corr_ps,
    input wire [   `MW_TICK_W-1:0] edge_tick,
    input wire                     late_evt,
    input wire [             31:0] pps_count,

    output wire [`MW_SPI_DIV_W-1:0] cfg_spi_div,
    output wire [`MW_SPI_CMD_W-1:0] cfg_spi_cmd,
    input  wire                     spi_busy,

    output wire [ `MW_STEER_W-1:0] shd_steer,
    output wire [  `MW_GAIN_W-1:0] shd_kp,
    output wire [  `MW_GAIN_W-1:0] shd_ki,
    output wire [ `MW_SHIFT_W-1:0] shd_avg_shift,
    output wire [ `MW_SHIFT_W-1:0] shd_rate_shift,
    output wire [ `MW_SHIFT_W-1:0] shd_drift_shift,
    output wire [  `MW_BIAS_W-1:0] shd_preset,
    output wire                    shd_preset_arm,
    input  wire                    preset_evt,
    output wire [   `MW_DAC_W-1:0] cfg_dac_center,
    output wire [   `MW_DAC_W-1:0] cfg_dac_min,
    output wire [   `MW_DAC_W-1:0] cfg_dac_max,
    output wire [  `MW_GAIN_W-1:0] cfg_aid_gain,
    output wire [   `MW_DAC_W-1:0] cfg_aid_ref,
    output wire [`MW_HOLD_N_W-1:0] cfg_hold_n,
    input  wire                    holdover,
    input  wire [  `MW_RATE_W-1:0] disc_rate,
    input  wire [  `MW_BIAS_W-1:0] stat_integ,
    input  wire [  `MW_RATE_W-1:0] stat_drift,
    input  wire [  `MW_BIAS_W-1:0] stat_bavg,
    input  wire [   `MW_DAC_W-1:0] stat_dac_word,
    input  wire                    sat_hi,
    input  wire                    sat_lo,
    input  wire                    sat_evt,
    input  wire                    holdover_evt,
    input  wire [   `MW_NCO_W-1:0] carr_aid,
    input  wire [   `MW_NCO_W-1:0] code_aid,

    output wire                            shd_single,
    output wire [            `MW_CH_W-1:0] shd_single_ch,
    output wire [        `MW_THRESH_W-1:0] cfg_median_thresh,
    output wire [        `MW_THRESH_W-1:0] cfg_slew_limit,
    output wire [`MW_NCH*`MW_WEIGHT_W-1:0] ch_weight,
    output wire                            m_pred_wr,
    output wire [            `MW_CH_W-1:0] m_pred_ch,
    output wire [    `MW_PRED_FIELD_W-1:0] m_pred_field,
    output wire [                    31:0] m_pred_wdata,
    output wire                            m_pred_commit,
    output wire [            `MW_CH_W-1:0] m_pred_commit_ch,
    output wire [            `MW_CH_W-1:0] m_pred_rd_ch,
    output wire [    `MW_PRED_FIELD_W-1:0] m_pred_rd_field,
    input  wire [                    31:0] m_pred_rdata,
    input  wire [             `MW_NCH-1:0] pred_committed,
    input  wire                            sol_done,
    input  wire                            sol_valid,
    input  wire [          `MW_BIAS_W-1:0] sol_bias,
    input  wire [          `MW_BIAS_W-1:0] sol_raw_bias,
    input  wire [          `MW_BIAS_W-1:0] sol_toffs,
    input  wire [             `MW_NCH-1:0] sol_used,
    input  wire [            `MW_CH_W-1:0] sol_count,
    input  wire [          `MW_TICK_W-1:0] sol_tick,
    output wire [            `MW_CH_W-1:0] res_rd_ch,
    input  wire [          `MW_BIAS_W-1:0] res_rd_data,
    input  wire [    `MW_RES_STATUS_W-1:0] res_rd_status,

    output wire [       `MW_GAIN_W-1:0] cfg_pll_k1,
    output wire [       `MW_GAIN_W-1:0] cfg_pll_k2,
    output wire [       `MW_GAIN_W-1:0] cfg_pll_k3,
    output wire [       `MW_GAIN_W-1:0] cfg_fll_k1,
    output wire [       `MW_GAIN_W-1:0] cfg_fll_k2,
    output wire [       `MW_GAIN_W-1:0] cfg_dll_k,
    output wire [                 31:0] cfg_lock,
    output wire [                 31:0] cfg_cn0,
    output wire [          `MW_NCH-1:0] cfg_nav_raw,
    input  wire [          `MW_NCH-1:0] ch_lock,
    input  wire [          `MW_NCH-1:0] ch_fll,
    input  wire [          `MW_NCH-1:0] ch_bitsync,
    input  wire [`MW_NCH*`MW_CN0_W-1:0] ch_cn0,
    input  wire [          `MW_NCH-1:0] lock_lost_evt,

    output wire                        m_pop,
    input  wire                        m_pop_empty,
    input  wire [                31:0] m_pop_data,
    output wire [`MW_FIFO_LEVEL_W-1:0] cfg_fifo_thresh,
    input  wire [`MW_FIFO_LEVEL_W-1:0] fifo_level,
    input  wire [                31:0] fifo_drop_count,
    input  wire                        fifo_drop_evt,
    input  wire                        fifo_avail_evt,

    output wire [`MW_NCH-1:0] ch_enable,

    output wire                  m_start_valid,
    output wire [  `MW_CH_W-1:0] m_start_ch,
    output wire [ `MW_NCO_W-1:0] m_start_carr,
    output wire [ `MW_NCO_W-1:0] m_start_code,
    output wire [`MW_CHIP_W-1:0] m_start_chip,
    output wire [ `MW_NCO_W-1:0] m_start_frac,
    output wire [`MW_TICK_W-1:0] m_start_tx_tick,
    output wire [`MW_TICK_W-1:0] m_start_tick,

    output wire                  m_txc_valid,
    output wire [  `MW_CH_W-1:0] m_txc_ch,
    output wire [ `MW_GEN_W-1:0] m_txc_gen,
    output wire [`MW_STEP_W-1:0] m_txc_ticks,

    output wire                   m_code_wr,
    output wire                   m_code_rd,
    output wire [`MW_CODE_AW-1:0] m_code_addr,
    output wire [           31:0] m_code_wdata,
    input  wire                   m_code_rvalid,
    input  wire [           31:0] m_code_rdata,

    input wire [          `MW_NCH-1:0] ch_running,
    input wire [          `MW_NCH-1:0] ch_lagged,
    input wire [`MW_NCH*`MW_GEN_W-1:0] ch_gen,
    input wire [          `MW_NCH-1:0] start_err_evt,
    input wire [          `MW_NCH-1:0] deadline_evt,
    input wire [          `MW_NCH-1:0] overrun_evt,
    input wire [          `MW_NCH-1:0] ho_drop_evt,
    input wire [          `MW_NCH-1:0] txc_refuse_evt,

    output wire                         acq_start,
    output wire                         acq_abort,
    output wire [         `MW_CH_W-1:0] cfg_acq_ch,
    output wire [  `MW_ACQ_SCALE_W-1:0] cfg_acq_scale,
    output wire [`MW_ACQ_ATTEMPT_W-1:0] cfg_acq_attempts,
    output wire                         cfg_acq_handover,
    output wire [        `MW_NCO_W-1:0] cfg_acq_if,
    output wire [        `MW_NCO_W-1:0] cfg_acq_dopp,
    output wire [ `MW_ACQ_THRESH_W-1:0] cfg_acq_ratio,
    output wire [ `MW_ACQ_THRESH_W-1:0] cfg_acq_dwell,
    input  wire                         acq_done_evt,
    input  wire [          `MW_NCH-1:0] acq_ho_drop_evt,
    input  wire                         acq_stat_busy,
    input  wire                         acq_stat_done,
    input  wire                         acq_stat_detected,
    input  wire                         acq_stat_aborted,
    input  wire                         acq_stat_handover,
    input  wire                         acq_stat_refused,
    input  wire                         acq_stat_ho_drop,
    input  wire [`MW_ACQ_ATTEMPT_W-1:0] acq_stat_attempts,
    input  wire [  `MW_ACQ_STATE_W-1:0] acq_stat_state,
    input  wire [   `MW_ACQ_CELL_W-1:0] acq_res_peak,
    input  wire [   `MW_ACQ_CELL_W-1:0] acq_res_second,
    input  wire [  `MW_ACQ_PHASE_W-1:0] acq_res_peak_phase,
    input  wire [    `MW_ACQ_BIN_W-1:0] acq_res_peak_bin,
    input  wire [  `MW_ACQ_NOISE_W-1:0] acq_res_noise,
    input  wire [   `MW_ACQ_CELL_W-1:0] acq_res_dwell_peak,
    input  wire [  `MW_ACQ_PHASE_W-1:0] acq_res_dwell_phase,
    input  wire [   `MW_ACQ_DBIN_W-1:0] acq_res_dwell_bin,
    input  wire [       `MW_TICK_W-1:0] acq_res_capt_tick,
    input  wire [  `MW_ACQ_COUNT_W-1:0] acq_res_clocks,
    input  wire [        `MW_NCO_W-1:0] acq_ho_carr,
    input  wire [        `MW_NCO_W-1:0] acq_ho_code,
    input  wire [       `MW_CHIP_W-1:0] acq_ho_chip,
    input  wire [        `MW_NCO_W-1:0] acq_ho_frac,
    input  wire [       `MW_TICK_W-1:0] acq_ho_tx_tick,
    input  wire [       `MW_TICK_W-1:0] acq_ho_tick
);

  localparam CH_OFFSET_LAST = `MW_CH_TXCORR;
  localparam [`MW_APB_AW-1:0] CH_REGION_END = `MW_REG_CH_BASE + `MW_NCH * `MW_REG_CH_STRIDE;
  localparam [`MW_APB_AW-1:0] CH_REGION_MASK = ~(`MW_REG_CH_BASE - 16'd1);

  // apb front end
  wire                  capture_read;
  wire                  access_error;
  wire                  read_waits;
  reg  [          31:0] read_data;
  wire                  write_done;
  wire [`MW_APB_AW-1:0] write_addr;
  wire [          31:0] write_data;

  mw_regs_apb u_apb (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_apb_psel    (s_apb_psel),
      .s_apb_penable (s_apb_penable),
      .s_apb_pwrite  (s_apb_pwrite),
      .s_apb_paddr   (s_apb_paddr),
      .s_apb_pwdata  (s_apb_pwdata),
      .s_apb_prdata  (s_apb_prdata),
      .s_apb_pready  (s_apb_pready),
      .s_apb_pslverr (s_apb_pslverr),
      .capture_read  (capture_read),
      .access_error  (access_error),
      .read_waits    (read_waits),
      .read_data     (read_data),
      .read_done     (m_code_rvalid),
      .read_done_data(m_code_rdata),
      .write_done    (write_done),
      .write_addr    (write_addr),
      .write_data    (write_data)
  );

  // address of the transfer on the bus
  wire [`MW_APB_AW-1:0] bus_addr = {s_apb_paddr[`MW_APB_AW-1:2], 2'b00};
  wire [7:0] bus_offset = bus_addr[7:0];
  wire [`MW_CH_W-1:0] bus_ch = bus_addr[8+:`MW_CH_W];
  wire bus_in_ch = ((bus_addr & CH_REGION_MASK) == `MW_REG_CH_BASE) & (bus_addr < CH_REGION_END)
                   & (bus_offset <= CH_OFFSET_LAST);
  wire bus_in_code = (bus_addr >= `MW_REG_CODE_BASE) & (bus_addr <= `MW_REG_CODE_LAST);
  wire [`MW_CODE_AW-1:0] bus_code_index = bus_addr[2+:`MW_CODE_AW];

  reg [`MW_CODE_WORDS-1:0] code_written_reg;
  integer word;
  wire [`MW_CODE_DEPTH-1:0] code_written = {
    {(`MW_CODE_DEPTH - `MW_CODE_WORDS) {1'b0}}, code_written_reg
  };

  // address of the write being completed
  wire [7:0] write_offset = write_addr[7:0];
  wire [`MW_CH_W-1:0] write_ch = write_addr[8+:`MW_CH_W];
  wire write_in_ch = ((write_addr & CH_REGION_MASK) == `MW_REG_CH_BASE)
                     & (write_addr < CH_REGION_END) & (write_offset <= CH_OFFSET_LAST);
  wire write_in_code = (write_addr >= `MW_REG_CODE_BASE) & (write_addr <= `MW_REG_CODE_LAST);
  wire [`MW_CODE_AW-1:0] write_code_index = write_addr[2+:`MW_CODE_AW];
  wire write_global = write_done & ~write_in_ch & ~write_in_code;
  wire write_window = write_done & write_in_ch;

  // configuration registers
  reg [`MW_IRQ_W-1:0] irq_enable_reg;
  wire [31:0] config_data;
  wire config_hit;
  wire [`MW_STEER_W-1:0] act_steer;

  mw_regs_config u_config (
      .clk(clk),
      .rst_n(rst_n),
      .write_en(write_global),
      .write_addr(write_addr),
      .write_data(write_data),
      .read_addr(bus_addr),
      .read_data(config_data),
      .read_hit(config_hit),
      .shadow_stb(shadow_stb),
      .tstep_stb(tstep_stb),
      .preset_evt(preset_evt),
      .start_tick(start_tick),
      .shd_period_ms(shd_period_ms),
      .shd_cable_ps(shd_cable_ps),
      .shd_user_ps(shd_user_ps),
      .shd_width(shd_width),
      .shd_step(shd_step),
      .shd_step_arm(shd_step_arm),
      .cfg_spi_div(cfg_spi_div),
      .cfg_spi_cmd(cfg_spi_cmd),
      .shd_steer(shd_steer),
      .shd_kp(shd_kp),
      .shd_ki(shd_ki),
      .shd_avg_shift(shd_avg_shift),
      .shd_rate_shift(shd_rate_shift),
      .shd_drift_shift(shd_drift_shift),
      .shd_preset(shd_preset),
      .shd_preset_arm(shd_preset_arm),
      .cfg_dac_center(cfg_dac_center),
      .cfg_dac_min(cfg_dac_min),
      .cfg_dac_max(cfg_dac_max),
      .cfg_aid_gain(cfg_aid_gain),
      .cfg_aid_ref(cfg_aid_ref),
      .cfg_hold_n(cfg_hold_n),
      .act_steer(act_steer),
      .shd_single(shd_single),
      .shd_single_ch(shd_single_ch),
      .cfg_median_thresh(cfg_median_thresh),
      .cfg_slew_limit(cfg_slew_limit),
      .cfg_pll_k1(cfg_pll_k1),
      .cfg_pll_k2(cfg_pll_k2),
      .cfg_pll_k3(cfg_pll_k3),
      .cfg_fll_k1(cfg_fll_k1),
      .cfg_fll_k2(cfg_fll_k2),
      .cfg_dll_k(cfg_dll_k),
      .cfg_lock(cfg_lock),
      .cfg_cn0(cfg_cn0),
      .cfg_nav_raw(cfg_nav_raw),
      .cfg_fifo_thresh(cfg_fifo_thresh)
  );

  // run request
  assign run_req = write_global & (write_addr == `MW_REG_CTRL) & write_data[`MW_CTRL_RUN];

  // shadow copy for the loop and solution units, also at an accepted start of the schedule
  assign shadow_stb = edge_stb | (run_req & ~running);

  // handover drops of the tracking bank and of acquisition
  wire [  `MW_NCH-1:0] ho_drop_any = ho_drop_evt | acq_ho_drop_evt;

  // interrupts
  reg  [`MW_IRQ_W-1:0] irq_status_reg;
  reg                  irq_reg;
  wire [`MW_IRQ_W-1:0] irq_events;

  assign irq_events[`MW_IRQ_CADENCE]       = cadence_evt;
  assign irq_events[`MW_IRQ_PPS_POSTED]    = corr_evt;
  assign irq_events[`MW_IRQ_PPS_CLAMP]     = clamp_evt;
  assign irq_events[`MW_IRQ_PPS_LATE]      = late_evt | target_drop_evt;
  assign irq_events[`MW_IRQ_EPOCH]         = sol_done;
  assign irq_events[`MW_IRQ_HOLDOVER]      = holdover_evt;
  assign irq_events[`MW_IRQ_DAC_SAT]       = sat_evt;
  assign irq_events[`MW_IRQ_FIFO_DROP]     = fifo_drop_evt;
  assign irq_events[`MW_IRQ_FIFO_AVAIL]    = fifo_avail_evt;
  assign irq_events[`MW_IRQ_START_ERR]     = |start_err_evt;
  assign irq_events[`MW_IRQ_DEADLINE]      = |deadline_evt;
  assign irq_events[`MW_IRQ_LOCK_LOST]     = |lock_lost_evt;
  assign irq_events[`MW_IRQ_OVERRUN]       = |overrun_evt;
  assign irq_events[`MW_IRQ_ACQ_DONE]      = acq_done_evt;
  assign irq_events[`MW_IRQ_STEP]          = step_evt;
  assign irq_events[`MW_IRQ_HANDOVER_DROP] = |ho_drop_any;
  assign irq_events[`MW_IRQ_RUN_ERR]       = run_err_evt;

  wire write_irq_status = write_global & (write_addr == `MW_REG_IRQ_STATUS);
  wire write_irq_enable = write_global & (write_addr == `MW_REG_IRQ_ENABLE);
  wire [`MW_IRQ_W-1:0] irq_clear = write_irq_status ? write_data[`MW_IRQ_W-1:0] : {`MW_IRQ_W{1'b0}};
  wire [`MW_IRQ_W-1:0] irq_status_next = (irq_status_reg & ~irq_clear) | irq_events;
  wire [`MW_IRQ_W-1:0] irq_enable_next = write_irq_enable ? write_data[`MW_IRQ_W-1:0] : irq_enable_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_status_reg <= {`MW_IRQ_W{1'b0}};
      irq_enable_reg <= {`MW_IRQ_W{1'b0}};
      irq_reg        <= 1'b0;
    end else begin
      irq_status_reg <= irq_status_next;
      irq_enable_reg <= irq_enable_next;
      irq_reg        <= |(irq_status_next & irq_enable_next);
    end
  end

  assign irq = irq_reg & rst_n;

  // unit status
  wire        read_global = capture_read & ~bus_in_ch & ~bus_in_code;
  wire [31:0] status_data;
  wire        status_hit;

  mw_regs_status u_status (
      .clk            (clk),
      .rst_n          (rst_n),
      .read_addr      (bus_addr),
      .read_capture   (read_global),
      .read_data      (status_data),
      .read_hit       (status_hit),
      .tick           (tick),
      .running        (running),
      .target_valid   (target_valid),
      .clamp_evt      (clamp_evt),
      .epoch_stb      (epoch_stb),
      .epoch_empty    (epoch_empty),
      .act_period_ms  (act_period_ms),
      .epoch_count    (epoch_count),
      .corr_ps        (corr_ps),
      .edge_tick      (edge_tick),
      .pps_count      (pps_count),
      .spi_busy       (spi_busy),
      .act_steer      (act_steer),
      .holdover       (holdover),
      .disc_rate      (disc_rate),
      .stat_integ     (stat_integ),
      .stat_drift     (stat_drift),
      .stat_bavg      (stat_bavg),
      .stat_dac_word  (stat_dac_word),
      .sat_hi         (sat_hi),
      .sat_lo         (sat_lo),
      .carr_aid       (carr_aid),
      .code_aid       (code_aid),
      .sol_done       (sol_done),
      .sol_valid      (sol_valid),
      .sol_bias       (sol_bias),
      .sol_raw_bias   (sol_raw_bias),
      .sol_toffs      (sol_toffs),
      .sol_used       (sol_used),
      .sol_count      (sol_count),
      .sol_tick       (sol_tick),
      .m_pop_empty    (m_pop_empty),
      .m_pop_data     (m_pop_data),
      .fifo_level     (fifo_level),
      .fifo_drop_count(fifo_drop_count)
  );

  // acquisition registers
  wire [31:0] acq_data;
  wire        acq_hit;
  wire        acq_ro;
  wire        acq_wo;

  mw_regs_acq u_acq (
      .clk            (clk),
      .rst_n          (rst_n),
      .write_en       (write_global),
      .write_addr     (write_addr),
      .write_data     (write_data),
      .read_addr      (bus_addr),
      .read_capture   (read_global),
      .read_data      (acq_data),
      .read_hit       (acq_hit),
      .read_only      (acq_ro),
      .write_only     (acq_wo),
      .acq_start      (acq_start),
      .acq_abort      (acq_abort),
      .cfg_ch         (cfg_acq_ch),
      .cfg_scale      (cfg_acq_scale),
      .cfg_attempts   (cfg_acq_attempts),
      .cfg_handover   (cfg_acq_handover),
      .cfg_if         (cfg_acq_if),
      .cfg_dopp       (cfg_acq_dopp),
      .cfg_ratio      (cfg_acq_ratio),
      .cfg_dwell      (cfg_acq_dwell),
      .stat_busy      (acq_stat_busy),
      .stat_done      (acq_stat_done),
      .stat_detected  (acq_stat_detected),
      .stat_aborted   (acq_stat_aborted),
      .stat_handover  (acq_stat_handover),
      .stat_refused   (acq_stat_refused),
      .stat_ho_drop   (acq_stat_ho_drop),
      .stat_attempts  (acq_stat_attempts),
      .stat_state     (acq_stat_state),
      .res_peak       (acq_res_peak),
      .res_second     (acq_res_second),
      .res_peak_phase (acq_res_peak_phase),
      .res_peak_bin   (acq_res_peak_bin),
      .res_noise      (acq_res_noise),
      .res_dwell_peak (acq_res_dwell_peak),
      .res_dwell_phase(acq_res_dwell_phase),
      .res_dwell_bin  (acq_res_dwell_bin),
      .res_capt_tick  (acq_res_capt_tick),
      .res_clocks     (acq_res_clocks),
      .ho_carr        (acq_ho_carr),
      .ho_code        (acq_ho_code),
      .ho_chip        (acq_ho_chip),
      .ho_frac        (acq_ho_frac),
      .ho_tx_tick     (acq_ho_tx_tick),
      .ho_tick        (acq_ho_tick)
  );

  // global read mux and decode
  reg [31:0] global_data;
  reg        global_mapped;
  reg        global_ro;

  always @(*) begin
    global_data   = 32'd0;
    global_mapped = 1'b1;
    global_ro     = 1'b0;
    case (bus_addr)
      `MW_REG_CTRL:       global_data[`MW_CTRL_RUN] = running;
      `MW_REG_IRQ_STATUS: global_data[`MW_IRQ_W-1:0] = irq_status_reg;
      `MW_REG_IRQ_ENABLE: global_data[`MW_IRQ_W-1:0] = irq_enable_reg;
      default: begin
        if (status_hit) begin
          global_data = status_data;
          global_ro   = 1'b1;
        end else if (acq_hit) begin
          global_data = acq_data;
          global_ro   = acq_ro;
        end else begin
          global_data   = config_data;
          global_mapped = config_hit;
        end
      end
    endcase
  end

  // channel windows
  wire [31:0] window_data;
  wire        window_ro;
  wire        window_wo;

  mw_regs_windows u_windows (
      .clk             (clk),
      .rst_n           (rst_n),
      .write_en        (write_window),
      .write_ch        (write_ch),
      .write_offset    (write_offset),
      .write_data      (write_data),
      .read_capture    (capture_read & bus_in_ch),
      .read_ch         (bus_ch),
      .read_offset     (bus_offset),
      .read_data       (window_data),
      .read_only       (window_ro),
      .write_only      (window_wo),
      .ch_weight       (ch_weight),
      .m_pred_wr       (m_pred_wr),
      .m_pred_ch       (m_pred_ch),
      .m_pred_field    (m_pred_field),
      .m_pred_wdata    (m_pred_wdata),
      .m_pred_commit   (m_pred_commit),
      .m_pred_commit_ch(m_pred_commit_ch),
      .m_pred_rd_ch    (m_pred_rd_ch),
      .m_pred_rd_field (m_pred_rd_field),
      .m_pred_rdata    (m_pred_rdata),
      .pred_committed  (pred_committed),
      .res_rd_ch       (res_rd_ch),
      .res_rd_data     (res_rd_data),
      .res_rd_status   (res_rd_status),
      .ch_lock         (ch_lock),
      .ch_fll          (ch_fll),
      .ch_bitsync      (ch_bitsync),
      .ch_cn0          (ch_cn0),
      .ch_enable       (ch_enable),
      .m_start_valid   (m_start_valid),
      .m_start_ch      (m_start_ch),
      .m_start_carr    (m_start_carr),
      .m_start_code    (m_start_code),
      .m_start_chip    (m_start_chip),
      .m_start_frac    (m_start_frac),
      .m_start_tx_tick (m_start_tx_tick),
      .m_start_tick    (m_start_tick),
      .m_txc_valid     (m_txc_valid),
      .m_txc_ch        (m_txc_ch),
      .m_txc_gen       (m_txc_gen),
      .m_txc_ticks     (m_txc_ticks),
      .ch_running      (ch_running),
      .ch_lagged       (ch_lagged),
      .ch_gen          (ch_gen),
      .start_err_evt   (start_err_evt),
      .deadline_evt    (deadline_evt),
      .overrun_evt     (overrun_evt),
      .ho_drop_evt     (ho_drop_any),
      .txc_refuse_evt  (txc_refuse_evt)
  );

  // transfer decode
  wire period_ok = (s_apb_pwdata >= `MW_PERIOD_MS_MIN) && (s_apb_pwdata <= `MW_PERIOD_MS_MAX);
  wire mapped = bus_in_code | bus_in_ch | (global_mapped & ~bus_in_ch & ~bus_in_code);
  wire read_only = bus_in_ch ? window_ro : (~bus_in_code & global_ro);
  wire write_only = (bus_in_ch & window_wo) | (acq_hit & acq_wo);

  assign access_error = ~mapped | (s_apb_pwrite & read_only) | (~s_apb_pwrite & write_only)
                        | (s_apb_pwrite & ~bus_in_ch & (bus_addr == `MW_REG_PERIOD) & ~period_ok);
  assign read_waits = bus_in_code & code_written[bus_code_index];

  always @(*) begin
    if (bus_in_ch) begin
      read_data = window_data;
    end else begin
      read_data = global_data;
    end
  end

  // fifo pop on a read of the data word
  assign m_pop = read_global & (bus_addr == `MW_REG_FIFO_DATA) & ~m_pop_empty;

  // code ram window; bit 31 of a channel's last word holds no chip

  // a word not written since reset reads as zero at once, without a ram
  // access, so no ram word is read before it is written
  always @(posedge clk) begin
    if (!rst_n) begin
      code_written_reg <= {`MW_CODE_WORDS{1'b0}};
    end else begin
      for (word = 0; word < `MW_CODE_WORDS; word = word + 1) begin
        if (m_code_wr && write_code_index == word[`MW_CODE_AW-1:0]) begin
          code_written_reg[word] <= 1'b1;
        end
      end
    end
  end

  wire write_last_word = (write_code_index[4:0] == `MW_CODE_LAST_WORD);

  assign m_code_wr = write_done & write_in_code;
  assign m_code_rd = capture_read & read_waits;
  assign m_code_addr = m_code_wr ? write_code_index : bus_code_index;
  assign m_code_wdata = write_last_word ? (write_data & ~(32'd1 << `MW_CODE_LAST_BIT)) : write_data;

endmodule
