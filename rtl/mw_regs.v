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
  localparam [`MW_APB_AW-1:0] CH_REGION_END = `MW_REG_CH_BASE + `MW_NCH * `MW_REG_CH_STRIDE;
  localparam [`MW_APB_AW-1:0] CH_REGION_MASK = ~(`MW_REG_CH_BASE - 16'd1);

  // loop engine configuration bits that are kept
  localparam [31:0] LOOP_GAIN_MASK = (32'd1 << `MW_LOOP_GAIN_USED_W) - 32'd1;
  localparam [31:0] LOCK_CFG_MASK = (32'd1 << `MW_LOCK_CFG_USED_W) - 32'd1;
  localparam [31:0] CN0_CFG_MASK = (((32'd1 << `MW_CN0_WIN_W) - 32'd1) << `MW_CN0_WIN_LSB)
                                   | (((32'd1 << `MW_CN0_BS_N_W) - 32'd1) << `MW_CN0_BS_N_LSB);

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

  // global registers
  reg [`MW_PERIOD_MS_W-1:0] period_reg;
  reg [`MW_PS_W-1:0] cable_reg;
  reg [`MW_PS_W-1:0] user_reg;
  reg [`MW_WIDTH_W-1:0] width_reg;
  reg [`MW_STEP_W-1:0] step_reg;
  reg step_arm_reg;
  reg [`MW_TICK_W-1:0] start_tick_reg;
  reg [`MW_STEER_W-1:0] steer_reg;
  reg single_reg;
  reg [`MW_CH_W-1:0] single_ch_reg;
  reg [`MW_GAIN_W-1:0] kp_reg;
  reg [`MW_GAIN_W-1:0] ki_reg;
  reg [`MW_SHIFT_W-1:0] avg_shift_reg;
  reg [`MW_SHIFT_W-1:0] rate_shift_reg;
  reg [`MW_SHIFT_W-1:0] drift_shift_reg;
  reg [`MW_BIAS_W-1:0] preset_reg;
  reg preset_arm_reg;
  reg [`MW_DAC_W-1:0] dac_center_reg;
  reg [`MW_DAC_W-1:0] dac_min_reg;
  reg [`MW_DAC_W-1:0] dac_max_reg;
  reg [`MW_GAIN_W-1:0] aid_gain_reg;
  reg [`MW_DAC_W-1:0] aid_ref_reg;
  reg [`MW_HOLD_N_W-1:0] hold_n_reg;
  reg [`MW_SPI_DIV_W-1:0] spi_div_reg;
  reg [`MW_SPI_CMD_W-1:0] spi_cmd_reg;
  reg [`MW_THRESH_W-1:0] median_thresh_reg;
  reg [`MW_THRESH_W-1:0] slew_limit_reg;
  reg [`MW_GAIN_W-1:0] pll_k1_reg;
  reg [`MW_GAIN_W-1:0] pll_k2_reg;
  reg [`MW_GAIN_W-1:0] pll_k3_reg;
  reg [`MW_GAIN_W-1:0] fll_k1_reg;
  reg [`MW_GAIN_W-1:0] fll_k2_reg;
  reg [`MW_GAIN_W-1:0] dll_k_reg;
  reg [31:0] lock_cfg_reg;
  reg [31:0] cn0_cfg_reg;
  reg [`MW_NCH-1:0] nav_raw_reg;
  reg [`MW_FIFO_LEVEL_W-1:0] fifo_thresh_reg;
  reg [`MW_IRQ_W-1:0] irq_enable_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      period_reg        <= `MW_RST_PERIOD;
      cable_reg         <= {`MW_PS_W{1'b0}};
      user_reg          <= {`MW_PS_W{1'b0}};
      width_reg         <= `MW_RST_WIDTH;
      step_reg          <= {`MW_STEP_W{1'b0}};
      start_tick_reg    <= {`MW_TICK_W{1'b0}};
      steer_reg         <= `MW_STEER_NORMAL;
      single_reg        <= 1'b0;
      single_ch_reg     <= {`MW_CH_W{1'b0}};
      kp_reg            <= {`MW_GAIN_W{1'b0}};
      ki_reg            <= {`MW_GAIN_W{1'b0}};
      avg_shift_reg     <= {`MW_SHIFT_W{1'b0}};
      rate_shift_reg    <= {`MW_SHIFT_W{1'b0}};
      drift_shift_reg   <= {`MW_SHIFT_W{1'b0}};
      preset_reg        <= {`MW_BIAS_W{1'b0}};
      dac_center_reg    <= `MW_RST_DAC_CENTER;
      dac_min_reg       <= `MW_RST_DAC_MIN;
      dac_max_reg       <= `MW_RST_DAC_MAX;
      aid_gain_reg      <= {`MW_GAIN_W{1'b0}};
      aid_ref_reg       <= `MW_RST_AID_REF;
      hold_n_reg        <= `MW_RST_HOLD_N;
      spi_div_reg       <= `MW_RST_SPI_DIV;
      spi_cmd_reg       <= `MW_RST_SPI_CMD;
      median_thresh_reg <= {`MW_THRESH_W{1'b0}};
      slew_limit_reg    <= {`MW_THRESH_W{1'b0}};
      pll_k1_reg        <= {`MW_GAIN_W{1'b0}};
      pll_k2_reg        <= {`MW_GAIN_W{1'b0}};
      pll_k3_reg        <= {`MW_GAIN_W{1'b0}};
      fll_k1_reg        <= {`MW_GAIN_W{1'b0}};
      fll_k2_reg        <= {`MW_GAIN_W{1'b0}};
      dll_k_reg         <= {`MW_GAIN_W{1'b0}};
      lock_cfg_reg      <= 32'd0;
      cn0_cfg_reg       <= 32'd0;
      nav_raw_reg       <= {`MW_NCH{1'b0}};
      fifo_thresh_reg   <= `MW_RST_FIFO_THRESH;
      irq_enable_reg    <= {`MW_IRQ_W{1'b0}};
    end else if (write_global) begin
      case (write_addr)
        `MW_REG_PERIOD:        period_reg <= write_data[`MW_PERIOD_MS_W-1:0];
        `MW_REG_CABLE_PS:      cable_reg <= write_data;
        `MW_REG_USER_PS:       user_reg <= write_data;
        `MW_REG_WIDTH:         width_reg <= write_data[`MW_WIDTH_W-1:0];
        `MW_REG_STEP:          step_reg <= write_data;
        `MW_REG_START_LO:      start_tick_reg[31:0] <= write_data;
        `MW_REG_START_HI:      start_tick_reg[`MW_TICK_W-1:32] <= write_data[`MW_START_HI_W-1:0];
        `MW_REG_MODE: begin
          steer_reg     <= write_data[`MW_MODE_STEER_LSB+:`MW_STEER_W];
          single_reg    <= write_data[`MW_MODE_SINGLE];
          single_ch_reg <= write_data[`MW_MODE_SINGLE_CH_LSB+:`MW_CH_W];
        end
        `MW_REG_KP:            kp_reg <= write_data;
        `MW_REG_KI:            ki_reg <= write_data;
        `MW_REG_FILTER: begin
          avg_shift_reg   <= write_data[`MW_FILTER_AVG_LSB+:`MW_SHIFT_W];
          rate_shift_reg  <= write_data[`MW_FILTER_RATE_LSB+:`MW_SHIFT_W];
          drift_shift_reg <= write_data[`MW_FILTER_DRIFT_LSB+:`MW_SHIFT_W];
        end
        `MW_REG_PRESET_LO:     preset_reg[31:0] <= write_data;
        `MW_REG_PRESET_HI:     preset_reg[`MW_BIAS_W-1:32] <= write_data;
        `MW_REG_DAC_CENTER:    dac_center_reg <= write_data[`MW_DAC_W-1:0];
        `MW_REG_DAC_MIN:       dac_min_reg <= write_data[`MW_DAC_W-1:0];
        `MW_REG_DAC_MAX:       dac_max_reg <= write_data[`MW_DAC_W-1:0];
        `MW_REG_AID_GAIN:      aid_gain_reg <= write_data;
        `MW_REG_AID_REF:       aid_ref_reg <= write_data[`MW_DAC_W-1:0];
        `MW_REG_HOLD_N:        hold_n_reg <= write_data[`MW_HOLD_N_W-1:0];
        `MW_REG_SPI_CFG: begin
          spi_div_reg <= write_data[`MW_SPI_CFG_DIV_LSB+:`MW_SPI_DIV_W];
          spi_cmd_reg <= write_data[`MW_SPI_CFG_CMD_LSB+:`MW_SPI_CMD_W];
        end
        `MW_REG_MEDIAN_THRESH: median_thresh_reg <= write_data;
        `MW_REG_SLEW_LIMIT:    slew_limit_reg <= write_data;
        `MW_REG_PLL_K1:        pll_k1_reg <= write_data & LOOP_GAIN_MASK;
        `MW_REG_PLL_K2:        pll_k2_reg <= write_data & LOOP_GAIN_MASK;
        `MW_REG_PLL_K3:        pll_k3_reg <= write_data & LOOP_GAIN_MASK;
        `MW_REG_FLL_K1:        fll_k1_reg <= write_data & LOOP_GAIN_MASK;
        `MW_REG_FLL_K2:        fll_k2_reg <= write_data & LOOP_GAIN_MASK;
        `MW_REG_DLL_K:         dll_k_reg <= write_data & LOOP_GAIN_MASK;
        `MW_REG_LOCK_CFG:      lock_cfg_reg <= write_data & LOCK_CFG_MASK;
        `MW_REG_CN0_CFG:       cn0_cfg_reg <= write_data & CN0_CFG_MASK;
        `MW_REG_NAV_RAW:       nav_raw_reg <= write_data[`MW_NCH-1:0];
        `MW_REG_FIFO_THRESH:   fifo_thresh_reg <= write_data[`MW_FIFO_LEVEL_W-1:0];
        `MW_REG_IRQ_ENABLE:    irq_enable_reg <= write_data[`MW_IRQ_W-1:0];
        default:               ;
      endcase
    end
  end

  // one-shot arm bits; a write in the clock of the hardware clear belongs
  // to the following edge, so the write wins
  wire write_step_ctrl = write_global & (write_addr == `MW_REG_STEP_CTRL);
  wire write_preset_ctrl = write_global & (write_addr == `MW_REG_PRESET_CTRL);
  wire step_arm_next = write_step_ctrl ? write_data[`MW_ARM] : (step_arm_reg & ~tstep_stb);
  wire preset_arm_next = write_preset_ctrl ? write_data[`MW_ARM] : (preset_arm_reg & ~preset_evt);

  always @(posedge clk) begin
    if (!rst_n) begin
      step_arm_reg   <= 1'b0;
      preset_arm_reg <= 1'b0;
    end else begin
      step_arm_reg   <= step_arm_next;
      preset_arm_reg <= preset_arm_next;
    end
  end

  // run request
  assign run_req = write_global & (write_addr == `MW_REG_CTRL) & write_data[`MW_CTRL_RUN];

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
      irq_reg        <= 1'b0;
    end else begin
      irq_status_reg <= irq_status_next;
      irq_reg        <= |(irq_status_next & irq_enable_next);
    end
  end

  assign irq = irq_reg & rst_n;

  // hardware-kept status
  reg [`MW_STEER_W-1:0] act_steer_reg;
  reg clamp_reg;
  reg [31:0] sol_epochs_reg;

  wire [`MW_STEER_W-1:0] steer_mode = (steer_reg == `MW_STEER_NORMAL || steer_reg == `MW_STEER_HOLDOVER)
                                      ? steer_reg : `MW_STEER_MEASURE;

  always @(posedge clk) begin
    if (!rst_n) begin
      act_steer_reg  <= `MW_STEER_NORMAL;
      clamp_reg      <= 1'b0;
      sol_epochs_reg <= 32'd0;
    end else begin
      if (edge_stb) begin
        act_steer_reg <= steer_mode;
      end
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
    disc_status_word[`MW_DS_AUTO_HOLDOVER] = holdover & (act_steer_reg == `MW_STEER_NORMAL);
    disc_status_word[`MW_DS_MEASURE] = (act_steer_reg == `MW_STEER_MEASURE);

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

      `MW_REG_PERIOD:    global_data[`MW_PERIOD_MS_W-1:0] = period_reg;
      `MW_REG_CABLE_PS:  global_data = cable_reg;
      `MW_REG_USER_PS:   global_data = user_reg;
      `MW_REG_WIDTH:     global_data[`MW_WIDTH_W-1:0] = width_reg;
      `MW_REG_STEP:      global_data = step_reg;
      `MW_REG_STEP_CTRL: global_data[`MW_ARM] = step_arm_reg;
      `MW_REG_START_LO:  global_data = start_tick_reg[31:0];
      `MW_REG_START_HI:  global_data[`MW_START_HI_W-1:0] = start_tick_reg[`MW_TICK_W-1:32];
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

      `MW_REG_MODE: begin
        global_data[`MW_MODE_STEER_LSB+:`MW_STEER_W] = steer_reg;
        global_data[`MW_MODE_SINGLE] = single_reg;
        global_data[`MW_MODE_SINGLE_CH_LSB+:`MW_CH_W] = single_ch_reg;
      end
      `MW_REG_KP:          global_data = kp_reg;
      `MW_REG_KI:          global_data = ki_reg;
      `MW_REG_FILTER: begin
        global_data[`MW_FILTER_AVG_LSB+:`MW_SHIFT_W]   = avg_shift_reg;
        global_data[`MW_FILTER_RATE_LSB+:`MW_SHIFT_W]  = rate_shift_reg;
        global_data[`MW_FILTER_DRIFT_LSB+:`MW_SHIFT_W] = drift_shift_reg;
      end
      `MW_REG_PRESET_LO:   global_data = preset_reg[31:0];
      `MW_REG_PRESET_HI:   global_data = preset_reg[`MW_BIAS_W-1:32];
      `MW_REG_PRESET_CTRL: global_data[`MW_ARM] = preset_arm_reg;
      `MW_REG_DAC_CENTER:  global_data[`MW_DAC_W-1:0] = dac_center_reg;
      `MW_REG_DAC_MIN:     global_data[`MW_DAC_W-1:0] = dac_min_reg;
      `MW_REG_DAC_MAX:     global_data[`MW_DAC_W-1:0] = dac_max_reg;
      `MW_REG_AID_GAIN:    global_data = aid_gain_reg;
      `MW_REG_AID_REF:     global_data[`MW_DAC_W-1:0] = aid_ref_reg;
      `MW_REG_HOLD_N:      global_data[`MW_HOLD_N_W-1:0] = hold_n_reg;
      `MW_REG_SPI_CFG: begin
        global_data[`MW_SPI_CFG_DIV_LSB+:`MW_SPI_DIV_W] = spi_div_reg;
        global_data[`MW_SPI_CFG_CMD_LSB+:`MW_SPI_CMD_W] = spi_cmd_reg;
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

      `MW_REG_MEDIAN_THRESH: global_data = median_thresh_reg;
      `MW_REG_SLEW_LIMIT:    global_data = slew_limit_reg;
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

      `MW_REG_PLL_K1:   global_data = pll_k1_reg;
      `MW_REG_PLL_K2:   global_data = pll_k2_reg;
      `MW_REG_PLL_K3:   global_data = pll_k3_reg;
      `MW_REG_FLL_K1:   global_data = fll_k1_reg;
      `MW_REG_FLL_K2:   global_data = fll_k2_reg;
      `MW_REG_DLL_K:    global_data = dll_k_reg;
      `MW_REG_LOCK_CFG: global_data = lock_cfg_reg;
      `MW_REG_CN0_CFG:  global_data = cn0_cfg_reg;
      `MW_REG_NAV_RAW:  global_data[`MW_NCH-1:0] = nav_raw_reg;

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
      `MW_REG_FIFO_THRESH: global_data[`MW_FIFO_LEVEL_W-1:0] = fifo_thresh_reg;

      default: global_mapped = 1'b0;
    endcase
  end

  // channel windows
  wire [`MW_NCH*32-1:0] ch_read_data;
  wire [`MW_NCH*`MW_NCO_W-1:0] ch_init_carr;
  wire [`MW_NCH*`MW_NCO_W-1:0] ch_init_code;
  wire [`MW_NCH*`MW_CHIP_W-1:0] ch_init_chip;
  wire [`MW_NCH*`MW_NCO_W-1:0] ch_init_frac;
  wire [`MW_NCH*`MW_TICK_W-1:0] ch_init_tx_tick;
  wire [`MW_NCH*`MW_TICK_W-1:0] ch_init_start_tick;
  wire [`MW_NCH*`MW_STEP_W-1:0] ch_txcorr;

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
  assign read_waits = bus_in_code & code_written_reg[bus_code_index];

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
  assign m_txc_gen        = ch_gen[write_ch*`MW_GEN_W+:`MW_GEN_W];
  assign m_txc_ticks      = ch_txcorr[write_ch*`MW_STEP_W+:`MW_STEP_W];

  // prediction staging writes
  assign m_pred_wr        = write_window & is_pred(write_offset);
  assign m_pred_ch        = write_ch;
  assign m_pred_field     = pred_field(write_offset);
  assign m_pred_wdata     = write_data;

  // code ram window; bit 31 of a channel's last word holds no chip

  // a word not written since reset reads as zero without touching the ram
  always @(posedge clk) begin
    if (!rst_n) begin
      code_written_reg <= {`MW_CODE_WORDS{1'b0}};
    end else if (m_code_wr) begin
      code_written_reg[write_code_index] <= 1'b1;
    end
  end

  wire write_last_word = (write_code_index[4:0] == `MW_CODE_LAST_WORD);

  assign m_code_wr = write_done & write_in_code;
  assign m_code_rd = capture_read & read_waits;
  assign m_code_addr = m_code_wr ? write_code_index : bus_code_index;
  assign m_code_wdata = write_last_word ? (write_data & ~(32'd1 << `MW_CODE_LAST_BIT)) : write_data;

  // outputs to the units
  assign start_tick = start_tick_reg;
  assign shd_period_ms = period_reg;
  assign shd_cable_ps = cable_reg;
  assign shd_user_ps = user_reg;
  assign shd_width       = (width_reg == {`MW_WIDTH_W{1'b0}}) ? {{(`MW_WIDTH_W - 1) {1'b0}}, 1'b1} : width_reg;
  assign shd_step = step_reg;
  assign shd_step_arm = step_arm_reg;

  assign cfg_spi_div     = (spi_div_reg == {`MW_SPI_DIV_W{1'b0}}) ? {{(`MW_SPI_DIV_W - 1) {1'b0}}, 1'b1} : spi_div_reg;
  assign cfg_spi_cmd = spi_cmd_reg;

  assign shd_steer = steer_mode;
  assign shd_kp = kp_reg;
  assign shd_ki = ki_reg;
  assign shd_avg_shift = avg_shift_reg;
  assign shd_rate_shift = rate_shift_reg;
  assign shd_drift_shift = drift_shift_reg;
  assign shd_preset = preset_reg;
  assign shd_preset_arm = preset_arm_reg;
  assign cfg_dac_center = dac_center_reg;
  assign cfg_dac_min = dac_min_reg;
  assign cfg_dac_max = dac_max_reg;
  assign cfg_aid_gain = aid_gain_reg;
  assign cfg_aid_ref = aid_ref_reg;
  assign cfg_hold_n = hold_n_reg;

  assign shd_single = single_reg;
  assign shd_single_ch = single_ch_reg;
  assign cfg_median_thresh = median_thresh_reg;
  assign cfg_slew_limit = slew_limit_reg;

  assign cfg_pll_k1 = pll_k1_reg;
  assign cfg_pll_k2 = pll_k2_reg;
  assign cfg_pll_k3 = pll_k3_reg;
  assign cfg_fll_k1 = fll_k1_reg;
  assign cfg_fll_k2 = fll_k2_reg;
  assign cfg_dll_k = dll_k_reg;
  assign cfg_lock = lock_cfg_reg;
  assign cfg_cn0 = cn0_cfg_reg;
  assign cfg_nav_raw = nav_raw_reg;

  assign cfg_fifo_thresh = fifo_thresh_reg;

endmodule
