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
    input  wire                       target_valid,
    input  wire                       clamp_evt,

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
    input wire [`MW_NCH*`MW_GEN_W-1:0] ch_gen,
    input wire [          `MW_NCH-1:0] start_err_evt,
    input wire [          `MW_NCH-1:0] deadline_evt,
    input wire [          `MW_NCH-1:0] overrun_evt,
    input wire                         ho_drop_evt
);

  localparam CH_OFFSET_LAST = `MW_CH_TXCORR;
  localparam CH_SLOTS = 1 << `MW_CH_W;
  localparam CH_SPARE = CH_SLOTS - `MW_NCH;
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
  wire cmd_write = write_window & (write_offset == `MW_CH_CMD);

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
      .edge_stb(edge_stb),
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

  // interrupts
  reg  [`MW_IRQ_W-1:0] irq_status_reg;
  reg                  irq_reg;
  wire [`MW_IRQ_W-1:0] irq_events;

  assign irq_events[`MW_IRQ_CADENCE]       = cadence_evt;
  assign irq_events[`MW_IRQ_PPS_POSTED]    = corr_evt;
  assign irq_events[`MW_IRQ_PPS_CLAMP]     = clamp_evt;
  assign irq_events[`MW_IRQ_PPS_LATE]      = late_evt;
  assign irq_events[`MW_IRQ_EPOCH]         = sol_done;
  assign irq_events[`MW_IRQ_HOLDOVER]      = holdover_evt;
  assign irq_events[`MW_IRQ_DAC_SAT]       = sat_evt;
  assign irq_events[`MW_IRQ_FIFO_DROP]     = fifo_drop_evt;
  assign irq_events[`MW_IRQ_FIFO_AVAIL]    = fifo_avail_evt;
  assign irq_events[`MW_IRQ_START_ERR]     = |start_err_evt;
  assign irq_events[`MW_IRQ_DEADLINE]      = |deadline_evt;
  assign irq_events[`MW_IRQ_LOCK_LOST]     = |lock_lost_evt;
  assign irq_events[`MW_IRQ_OVERRUN]       = |overrun_evt;
  assign irq_events[`MW_IRQ_ACQ_DONE]      = 1'b0;
  assign irq_events[`MW_IRQ_STEP]          = step_evt;
  assign irq_events[`MW_IRQ_HANDOVER_DROP] = ho_drop_evt;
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

  // hardware-kept status
  reg clamp_reg;
  reg [31:0] sol_epochs_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      clamp_reg      <= 1'b0;
      sol_epochs_reg <= 32'd0;
    end else begin
      clamp_reg <= clamp_evt | (clamp_reg & ~target_valid);
      if (sol_done) begin
        sol_epochs_reg <= sol_epochs_reg + 32'd1;
      end
    end
  end

  // low-word snapshots
  reg  [  `MW_TICK_W-33:0] tick_hi_reg;
  reg  [  `MW_TICK_W-33:0] edge_hi_reg;
  reg  [`MW_CORR_PS_W-1:0] corr_reg;
  reg  [             31:0] integ_hi_reg;
  reg  [             31:0] drift_hi_reg;
  reg  [             31:0] bavg_hi_reg;
  reg  [             31:0] rate_hi_reg;
  reg  [             31:0] raw_bias_hi_reg;
  reg  [             31:0] bias_hi_reg;
  reg  [             31:0] toffs_hi_reg;
  reg  [  `MW_TICK_W-33:0] sol_tick_hi_reg;

  wire                     read_global = capture_read & ~bus_in_ch & ~bus_in_code;

  always @(posedge clk) begin
    if (!rst_n) begin
      tick_hi_reg     <= {(`MW_TICK_W - 32) {1'b0}};
      edge_hi_reg     <= {(`MW_TICK_W - 32) {1'b0}};
      corr_reg        <= {`MW_CORR_PS_W{1'b0}};
      integ_hi_reg    <= 32'd0;
      drift_hi_reg    <= 32'd0;
      bavg_hi_reg     <= 32'd0;
      rate_hi_reg     <= 32'd0;
      raw_bias_hi_reg <= 32'd0;
      bias_hi_reg     <= 32'd0;
      toffs_hi_reg    <= 32'd0;
      sol_tick_hi_reg <= {(`MW_TICK_W - 32) {1'b0}};
    end else if (read_global) begin
      case (bus_addr)
        `MW_REG_TICK_LO:     tick_hi_reg <= tick[`MW_TICK_W-1:32];
        `MW_REG_EDGE_LO: begin
          edge_hi_reg <= edge_tick[`MW_TICK_W-1:32];
          corr_reg    <= corr_ps;
        end
        `MW_REG_INTEG_LO:    integ_hi_reg <= stat_integ[`MW_BIAS_W-1:32];
        `MW_REG_DRIFT_LO:    drift_hi_reg <= stat_drift[`MW_RATE_W-1:32];
        `MW_REG_BAVG_LO:     bavg_hi_reg <= stat_bavg[`MW_BIAS_W-1:32];
        `MW_REG_RATE_LO:     rate_hi_reg <= disc_rate[`MW_RATE_W-1:32];
        `MW_REG_RAW_BIAS_LO: raw_bias_hi_reg <= sol_raw_bias[`MW_BIAS_W-1:32];
        `MW_REG_BIAS_LO:     bias_hi_reg <= sol_bias[`MW_BIAS_W-1:32];
        `MW_REG_TOFFS_LO:    toffs_hi_reg <= sol_toffs[`MW_BIAS_W-1:32];
        `MW_REG_SOL_TICK_LO: sol_tick_hi_reg <= sol_tick[`MW_TICK_W-1:32];
        default:             ;
      endcase
    end
  end

  // status words
  wire [31:0] status_word;
  assign status_word[`MW_STS_RUNNING] = running;
  assign status_word[`MW_STS_HOLDOVER] = holdover;
  assign status_word[`MW_STS_DAC_HIGH] = sat_hi;
  assign status_word[`MW_STS_DAC_LOW] = sat_lo;
  assign status_word[`MW_STS_FIFO_NOT_EMPTY] = |fifo_level;
  assign status_word[`MW_STS_SPI_BUSY] = spi_busy;
  assign status_word[`MW_STS_PERIOD_LSB-1:`MW_STS_SPI_BUSY+1] = {(`MW_STS_PERIOD_LSB - `MW_STS_SPI_BUSY - 1) {1'b0}};
  assign status_word[`MW_STS_PERIOD_LSB+:`MW_PERIOD_MS_W] = act_period_ms;
  assign status_word[31:`MW_STS_PERIOD_LSB+`MW_PERIOD_MS_W] = {(32 - `MW_STS_PERIOD_LSB - `MW_PERIOD_MS_W) {1'b0}};

  reg [31:0] tb_status_word;
  reg [31:0] disc_status_word;
  reg [31:0] sol_status_word;

  always @(*) begin
    tb_status_word = 32'd0;
    tb_status_word[`MW_TBS_PERIOD_LSB+:`MW_PERIOD_MS_W] = act_period_ms;
    tb_status_word[`MW_TBS_CLAMP] = clamp_reg;

    disc_status_word = 32'd0;
    disc_status_word[`MW_DS_HOLDOVER] = holdover;
    disc_status_word[`MW_DS_DAC_HIGH] = sat_hi;
    disc_status_word[`MW_DS_DAC_LOW] = sat_lo;
    disc_status_word[`MW_DS_AUTO_HOLDOVER] = holdover & (act_steer == `MW_STEER_NORMAL);
    disc_status_word[`MW_DS_MEASURE] = (act_steer == `MW_STEER_MEASURE);

    sol_status_word = 32'd0;
    sol_status_word[`MW_SOLS_USED_LSB+:`MW_NCH] = sol_used;
    sol_status_word[`MW_SOLS_COUNT_LSB+:`MW_CH_W] = sol_count;
    sol_status_word[`MW_SOLS_VALID] = sol_valid;
  end

  // global read mux and decode
  reg [31:0] global_data;
  reg        global_mapped;
  reg        global_ro;

  always @(*) begin
    global_data   = 32'd0;
    global_mapped = 1'b1;
    global_ro     = 1'b0;
    case (bus_addr)
      `MW_REG_ID: begin
        global_data = `MW_ID_VALUE;
        global_ro   = 1'b1;
      end
      `MW_REG_CTRL: global_data[`MW_CTRL_RUN] = running;
      `MW_REG_STATUS: begin
        global_data = status_word;
        global_ro   = 1'b1;
      end
      `MW_REG_IRQ_STATUS: global_data[`MW_IRQ_W-1:0] = irq_status_reg;
      `MW_REG_IRQ_ENABLE: global_data[`MW_IRQ_W-1:0] = irq_enable_reg;
      `MW_REG_TICK_LO: begin
        global_data = tick[31:0];
        global_ro   = 1'b1;
      end
      `MW_REG_TICK_HI: begin
        global_data[`MW_TICK_W-33:0] = tick_hi_reg;
        global_ro = 1'b1;
      end

      `MW_REG_CORR_PS: begin
        global_data = {{(32 - `MW_CORR_PS_W) {corr_reg[`MW_CORR_PS_W-1]}}, corr_reg};
        global_ro   = 1'b1;
      end
      `MW_REG_EDGE_LO: begin
        global_data = edge_tick[31:0];
        global_ro   = 1'b1;
      end
      `MW_REG_EDGE_HI: begin
        global_data[`MW_TICK_W-33:0] = edge_hi_reg;
        global_ro = 1'b1;
      end
      `MW_REG_PPS_COUNT: begin
        global_data = pps_count;
        global_ro   = 1'b1;
      end
      `MW_REG_EPOCH_COUNT: begin
        global_data = epoch_count;
        global_ro   = 1'b1;
      end
      `MW_REG_TB_STATUS: begin
        global_data = tb_status_word;
        global_ro   = 1'b1;
      end

      `MW_REG_DAC_WORD: begin
        global_data[`MW_DAC_W-1:0] = stat_dac_word;
        global_ro = 1'b1;
      end
      `MW_REG_DISC_STATUS: begin
        global_data = disc_status_word;
        global_ro   = 1'b1;
      end
      `MW_REG_INTEG_LO: begin
        global_data = stat_integ[31:0];
        global_ro   = 1'b1;
      end
      `MW_REG_INTEG_HI: begin
        global_data = integ_hi_reg;
        global_ro   = 1'b1;
      end
      `MW_REG_DRIFT_LO: begin
        global_data = stat_drift[31:0];
        global_ro   = 1'b1;
      end
      `MW_REG_DRIFT_HI: begin
        global_data = drift_hi_reg;
        global_ro   = 1'b1;
      end
      `MW_REG_BAVG_LO: begin
        global_data = stat_bavg[31:0];
        global_ro   = 1'b1;
      end
      `MW_REG_BAVG_HI: begin
        global_data = bavg_hi_reg;
        global_ro   = 1'b1;
      end
      `MW_REG_RATE_LO: begin
        global_data = disc_rate[31:0];
        global_ro   = 1'b1;
      end
      `MW_REG_RATE_HI: begin
        global_data = rate_hi_reg;
        global_ro   = 1'b1;
      end
      `MW_REG_CARR_AID: begin
        global_data = carr_aid;
        global_ro   = 1'b1;
      end
      `MW_REG_CODE_AID: begin
        global_data = code_aid;
        global_ro   = 1'b1;
      end

      `MW_REG_RAW_BIAS_LO: begin
        global_data = sol_raw_bias[31:0];
        global_ro   = 1'b1;
      end
      `MW_REG_RAW_BIAS_HI: begin
        global_data = raw_bias_hi_reg;
        global_ro   = 1'b1;
      end
      `MW_REG_BIAS_LO: begin
        global_data = sol_bias[31:0];
        global_ro   = 1'b1;
      end
      `MW_REG_BIAS_HI: begin
        global_data = bias_hi_reg;
        global_ro   = 1'b1;
      end
      `MW_REG_TOFFS_LO: begin
        global_data = sol_toffs[31:0];
        global_ro   = 1'b1;
      end
      `MW_REG_TOFFS_HI: begin
        global_data = toffs_hi_reg;
        global_ro   = 1'b1;
      end
      `MW_REG_SOL_STATUS: begin
        global_data = sol_status_word;
        global_ro   = 1'b1;
      end
      `MW_REG_SOL_TICK_LO: begin
        global_data = sol_tick[31:0];
        global_ro   = 1'b1;
      end
      `MW_REG_SOL_TICK_HI: begin
        global_data[`MW_TICK_W-33:0] = sol_tick_hi_reg;
        global_ro = 1'b1;
      end
      `MW_REG_SOL_COUNT: begin
        global_data = sol_epochs_reg;
        global_ro   = 1'b1;
      end


      `MW_REG_FIFO_DATA: begin
        global_data = m_pop_empty ? 32'd0 : m_pop_data;
        global_ro   = 1'b1;
      end
      `MW_REG_FIFO_LEVEL: begin
        global_data[`MW_FIFO_LEVEL_W-1:0] = fifo_level;
        global_ro = 1'b1;
      end
      `MW_REG_FIFO_DROPS: begin
        global_data = fifo_drop_count;
        global_ro   = 1'b1;
      end

      default: begin
        global_data   = config_data;
        global_mapped = config_hit;
      end
    endcase
  end

  // channel windows
  // vectors cover every channel number so that a select never runs past
  // the end; the slots above the last channel read as zero
  wire [CH_SLOTS*32-1:0] ch_read_data;
  wire [CH_SLOTS*`MW_NCO_W-1:0] ch_init_carr;
  wire [CH_SLOTS*`MW_NCO_W-1:0] ch_init_code;
  wire [CH_SLOTS*`MW_CHIP_W-1:0] ch_init_chip;
  wire [CH_SLOTS*`MW_NCO_W-1:0] ch_init_frac;
  wire [CH_SLOTS*`MW_TICK_W-1:0] ch_init_tx_tick;
  wire [CH_SLOTS*`MW_TICK_W-1:0] ch_init_start_tick;
  wire [CH_SLOTS*`MW_STEP_W-1:0] ch_txcorr;
  wire [CH_SLOTS*`MW_GEN_W-1:0] ch_gen_slots;

  assign ch_read_data[CH_SLOTS*32-1:`MW_NCH*32] = {(CH_SPARE * 32) {1'b0}};
  assign ch_init_carr[CH_SLOTS*`MW_NCO_W-1:`MW_NCH*`MW_NCO_W] = {(CH_SPARE * `MW_NCO_W) {1'b0}};
  assign ch_init_code[CH_SLOTS*`MW_NCO_W-1:`MW_NCH*`MW_NCO_W] = {(CH_SPARE * `MW_NCO_W) {1'b0}};
  assign ch_init_chip[CH_SLOTS*`MW_CHIP_W-1:`MW_NCH*`MW_CHIP_W] = {(CH_SPARE * `MW_CHIP_W) {1'b0}};
  assign ch_init_frac[CH_SLOTS*`MW_NCO_W-1:`MW_NCH*`MW_NCO_W] = {(CH_SPARE * `MW_NCO_W) {1'b0}};
  assign ch_init_tx_tick[CH_SLOTS*`MW_TICK_W-1:`MW_NCH*`MW_TICK_W] = {(CH_SPARE * `MW_TICK_W) {1'b0}};
  assign ch_init_start_tick[CH_SLOTS*`MW_TICK_W-1:`MW_NCH*`MW_TICK_W] = {(CH_SPARE * `MW_TICK_W) {1'b0}};
  assign ch_txcorr[CH_SLOTS*`MW_STEP_W-1:`MW_NCH*`MW_STEP_W] = {(CH_SPARE * `MW_STEP_W) {1'b0}};
  assign ch_gen_slots = {{(CH_SPARE * `MW_GEN_W) {1'b0}}, ch_gen};

  genvar ch;
  generate
    for (ch = 0; ch < `MW_NCH; ch = ch + 1) begin : g_ch
      mw_regs_channel u_channel (
          .clk(clk),
          .rst_n(rst_n),
          .write_en(write_window & (write_ch == ch)),
          .write_offset(write_offset),
          .write_data(write_data),
          .read_offset(bus_offset),
          .read_data(ch_read_data[ch*32+:32]),
          .resid_capture  (capture_read & bus_in_ch & (bus_ch == ch) & (bus_offset == `MW_CH_RESID_LO)),
          .resid_hi(res_rd_data[`MW_BIAS_W-1:32]),
          .running(ch_running[ch]),
          .lock(ch_lock[ch]),
          .fll(ch_fll[ch]),
          .bitsync(ch_bitsync[ch]),
          .gen(ch_gen[ch*`MW_GEN_W+:`MW_GEN_W]),
          .cn0(ch_cn0[ch*`MW_CN0_W+:`MW_CN0_W]),
          .start_err_evt(start_err_evt[ch]),
          .deadline_evt(deadline_evt[ch]),
          .overrun_evt(overrun_evt[ch]),
          .pred_committed(pred_committed[ch]),
          .enable(ch_enable[ch]),
          .init_carr(ch_init_carr[ch*`MW_NCO_W+:`MW_NCO_W]),
          .init_code(ch_init_code[ch*`MW_NCO_W+:`MW_NCO_W]),
          .init_chip(ch_init_chip[ch*`MW_CHIP_W+:`MW_CHIP_W]),
          .init_frac(ch_init_frac[ch*`MW_NCO_W+:`MW_NCO_W]),
          .init_tx_tick(ch_init_tx_tick[ch*`MW_TICK_W+:`MW_TICK_W]),
          .init_start_tick(ch_init_start_tick[ch*`MW_TICK_W+:`MW_TICK_W]),
          .weight(ch_weight[ch*`MW_WEIGHT_W+:`MW_WEIGHT_W]),
          .txcorr(ch_txcorr[ch*`MW_STEP_W+:`MW_STEP_W])
      );
    end
  endgenerate

  // prediction fields by window offset
  function [`MW_PRED_FIELD_W-1:0] pred_field;
    input [7:0] offset;
    begin
      case (offset)
        `MW_CH_PRED_C0_HI:   pred_field = `MW_PRED_C0_HI;
        `MW_CH_PRED_C1:      pred_field = `MW_PRED_C1;
        `MW_CH_PRED_C2:      pred_field = `MW_PRED_C2;
        `MW_CH_PRED_TREF_LO: pred_field = `MW_PRED_TREF_LO;
        `MW_CH_PRED_TREF_HI: pred_field = `MW_PRED_TREF_HI;
        default:             pred_field = `MW_PRED_C0_LO;
      endcase
    end
  endfunction

  function is_pred;
    input [7:0] offset;
    begin
      is_pred = (offset >= `MW_CH_PRED_C0_LO) && (offset <= `MW_CH_PRED_TREF_HI);
    end
  endfunction

  // window read mux and decode
  reg [31:0] window_data;
  reg        window_ro;
  reg        window_wo;

  always @(*) begin
    window_data = ch_read_data[bus_ch*32+:32];
    window_ro   = 1'b0;
    window_wo   = 1'b0;
    if (is_pred(bus_offset)) begin
      window_data = m_pred_rdata;
    end
    case (bus_offset)
      `MW_CH_CMD: window_wo = 1'b1;
      `MW_CH_STATUS, `MW_CH_CN0, `MW_CH_RESID_HI: window_ro = 1'b1;
      `MW_CH_RESID_LO: begin
        window_data = res_rd_data[31:0];
        window_ro   = 1'b1;
      end
      `MW_CH_RESID_STATUS: begin
        window_data = {{(32 - `MW_RES_STATUS_W) {1'b0}}, res_rd_status};
        window_ro   = 1'b1;
      end
      default: ;
    endcase
  end

  assign m_pred_rd_ch    = bus_ch;
  assign m_pred_rd_field = pred_field(bus_offset);
  assign res_rd_ch       = bus_ch;

  // transfer decode
  wire period_ok = (s_apb_pwdata >= `MW_PERIOD_MS_MIN) && (s_apb_pwdata <= `MW_PERIOD_MS_MAX);
  wire mapped = bus_in_code | bus_in_ch | (global_mapped & ~bus_in_ch & ~bus_in_code);
  wire read_only = bus_in_ch ? window_ro : (~bus_in_code & global_ro);
  wire write_only = bus_in_ch & window_wo;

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
  assign m_pop            = read_global & (bus_addr == `MW_REG_FIFO_DATA) & ~m_pop_empty;

  // channel commands
  assign m_start_valid    = cmd_write & write_data[`MW_CMD_START];
  assign m_start_ch       = write_ch;
  assign m_start_carr     = ch_init_carr[write_ch*`MW_NCO_W+:`MW_NCO_W];
  assign m_start_code     = ch_init_code[write_ch*`MW_NCO_W+:`MW_NCO_W];
  assign m_start_chip     = ch_init_chip[write_ch*`MW_CHIP_W+:`MW_CHIP_W];
  assign m_start_frac     = ch_init_frac[write_ch*`MW_NCO_W+:`MW_NCO_W];
  assign m_start_tx_tick  = ch_init_tx_tick[write_ch*`MW_TICK_W+:`MW_TICK_W];
  assign m_start_tick     = ch_init_start_tick[write_ch*`MW_TICK_W+:`MW_TICK_W];

  assign m_pred_commit    = cmd_write & write_data[`MW_CMD_COMMIT];
  assign m_pred_commit_ch = write_ch;

  assign m_txc_valid      = cmd_write & write_data[`MW_CMD_TXCORR];
  assign m_txc_ch         = write_ch;
  assign m_txc_gen        = ch_gen_slots[write_ch*`MW_GEN_W+:`MW_GEN_W];
  assign m_txc_ticks      = ch_txcorr[write_ch*`MW_STEP_W+:`MW_STEP_W];

  // prediction staging writes
  assign m_pred_wr        = write_window & is_pred(write_offset);
  assign m_pred_ch        = write_ch;
  assign m_pred_field     = pred_field(write_offset);
  assign m_pred_wdata     = write_data;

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
