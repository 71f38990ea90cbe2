`include "mw_defs.vh"

module mw_regs_config (
    input wire clk,
    input wire rst_n,

    input wire                  write_en,
    input wire [`MW_APB_AW-1:0] write_addr,
    input wire [          31:0] write_data,

    input  wire [`MW_APB_AW-1:0] read_addr,
    output reg  [          31:0] read_data,
    output reg                   read_hit,

    input wire shadow_stb,
    input wire tstep_stb,
    input wire preset_evt,

    output wire [     `MW_TICK_W-1:0] start_tick,
    output wire [`MW_PERIOD_MS_W-1:0] shd_period_ms,
    output wire [       `MW_PS_W-1:0] shd_cable_ps,
    output wire [       `MW_PS_W-1:0] shd_user_ps,
    output wire [    `MW_WIDTH_W-1:0] shd_width,
    output wire [     `MW_STEP_W-1:0] shd_step,
    output wire                       shd_step_arm,

    output wire [`MW_SPI_DIV_W-1:0] cfg_spi_div,
    output wire [`MW_SPI_CMD_W-1:0] cfg_spi_cmd,

    output wire [ `MW_STEER_W-1:0] shd_steer,
    output wire [  `MW_GAIN_W-1:0] shd_kp,
    output wire [  `MW_GAIN_W-1:0] shd_ki,
    output wire [ `MW_SHIFT_W-1:0] shd_avg_shift,
    output wire [ `MW_SHIFT_W-1:0] shd_rate_shift,
    output wire [ `MW_SHIFT_W-1:0] shd_drift_shift,
    output wire [  `MW_BIAS_W-1:0] shd_preset,
    output wire                    shd_preset_arm,
    output wire [   `MW_DAC_W-1:0] cfg_dac_center,
    output wire [   `MW_DAC_W-1:0] cfg_dac_min,
    output wire [   `MW_DAC_W-1:0] cfg_dac_max,
    output wire [  `MW_GAIN_W-1:0] cfg_aid_gain,
    output wire [   `MW_DAC_W-1:0] cfg_aid_ref,
    output wire [`MW_HOLD_N_W-1:0] cfg_hold_n,
    output wire [ `MW_STEER_W-1:0] act_steer,

    output wire                    shd_single,
    output wire [    `MW_CH_W-1:0] shd_single_ch,
    output wire [`MW_THRESH_W-1:0] cfg_median_thresh,
    output wire [`MW_THRESH_W-1:0] cfg_slew_limit,

    output wire [`MW_GAIN_W-1:0] cfg_pll_k1,
    output wire [`MW_GAIN_W-1:0] cfg_pll_k2,
    output wire [`MW_GAIN_W-1:0] cfg_pll_k3,
    output wire [`MW_GAIN_W-1:0] cfg_fll_k1,
    output wire [`MW_GAIN_W-1:0] cfg_fll_k2,
    output wire [`MW_GAIN_W-1:0] cfg_dll_k,
    output wire [          31:0] cfg_lock,
    output wire [          31:0] cfg_cn0,
    output wire [   `MW_NCH-1:0] cfg_nav_raw,

    output wire [`MW_FIFO_LEVEL_W-1:0] cfg_fifo_thresh
);

  // loop engine configuration bits that are kept
  localparam [31:0] LOOP_GAIN_MASK = (32'd1 << `MW_LOOP_GAIN_USED_W) - 32'd1;
  localparam [31:0] LOCK_CFG_MASK = (32'd1 << `MW_LOCK_CFG_USED_W) - 32'd1;
  localparam [31:0] CN0_CFG_MASK = (((32'd1 << `MW_CN0_WIN_W) - 32'd1) << `MW_CN0_WIN_LSB)
                                   | (((32'd1 << `MW_CN0_BS_N_W) - 32'd1) << `MW_CN0_BS_N_LSB);

  reg [`MW_PERIOD_MS_W-1:0] period_reg;
  reg [`MW_PS_W-1:0] cable_reg;
  reg [`MW_PS_W-1:0] user_reg;
  reg [`MW_WIDTH_W-1:0] width_reg;
  reg [`MW_STEP_W-1:0] step_reg;
  reg step_arm_reg;
  reg [`MW_TICK_W-1:0] start_tick_reg;
  reg [`MW_STEER_W-1:0] steer_reg;
  reg [`MW_STEER_W-1:0] act_steer_reg;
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
    end else if (write_en) begin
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
        default:               ;
      endcase
    end
  end

  // one-shot arm bits; a write in the clock of the hardware clear belongs
  // to the following edge, so the write wins
  wire write_step_ctrl = write_en & (write_addr == `MW_REG_STEP_CTRL);
  wire write_preset_ctrl = write_en & (write_addr == `MW_REG_PRESET_CTRL);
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

  // steering mode as the units take it, and its copy at the last shadow strobe
  wire [`MW_STEER_W-1:0] steer_mode = (steer_reg == `MW_STEER_NORMAL || steer_reg == `MW_STEER_HOLDOVER)
                                      ? steer_reg : `MW_STEER_MEASURE;

  always @(posedge clk) begin
    if (!rst_n) begin
      act_steer_reg <= `MW_STEER_NORMAL;
    end else if (shadow_stb) begin
      act_steer_reg <= steer_mode;
    end
  end

  // read back
  always @(*) begin
    read_data = 32'd0;
    read_hit  = 1'b1;
    case (read_addr)
      `MW_REG_PERIOD:        read_data[`MW_PERIOD_MS_W-1:0] = period_reg;
      `MW_REG_CABLE_PS:      read_data = cable_reg;
      `MW_REG_USER_PS:       read_data = user_reg;
      `MW_REG_WIDTH:         read_data[`MW_WIDTH_W-1:0] = width_reg;
      `MW_REG_STEP:          read_data = step_reg;
      `MW_REG_STEP_CTRL:     read_data[`MW_ARM] = step_arm_reg;
      `MW_REG_START_LO:      read_data = start_tick_reg[31:0];
      `MW_REG_START_HI:      read_data[`MW_START_HI_W-1:0] = start_tick_reg[`MW_TICK_W-1:32];
      `MW_REG_MODE: begin
        read_data[`MW_MODE_STEER_LSB+:`MW_STEER_W] = steer_reg;
        read_data[`MW_MODE_SINGLE] = single_reg;
        read_data[`MW_MODE_SINGLE_CH_LSB+:`MW_CH_W] = single_ch_reg;
      end
      `MW_REG_KP:            read_data = kp_reg;
      `MW_REG_KI:            read_data = ki_reg;
      `MW_REG_FILTER: begin
        read_data[`MW_FILTER_AVG_LSB+:`MW_SHIFT_W]   = avg_shift_reg;
        read_data[`MW_FILTER_RATE_LSB+:`MW_SHIFT_W]  = rate_shift_reg;
        read_data[`MW_FILTER_DRIFT_LSB+:`MW_SHIFT_W] = drift_shift_reg;
      end
      `MW_REG_PRESET_LO:     read_data = preset_reg[31:0];
      `MW_REG_PRESET_HI:     read_data = preset_reg[`MW_BIAS_W-1:32];
      `MW_REG_PRESET_CTRL:   read_data[`MW_ARM] = preset_arm_reg;
      `MW_REG_DAC_CENTER:    read_data[`MW_DAC_W-1:0] = dac_center_reg;
      `MW_REG_DAC_MIN:       read_data[`MW_DAC_W-1:0] = dac_min_reg;
      `MW_REG_DAC_MAX:       read_data[`MW_DAC_W-1:0] = dac_max_reg;
      `MW_REG_AID_GAIN:      read_data = aid_gain_reg;
      `MW_REG_AID_REF:       read_data[`MW_DAC_W-1:0] = aid_ref_reg;
      `MW_REG_HOLD_N:        read_data[`MW_HOLD_N_W-1:0] = hold_n_reg;
      `MW_REG_SPI_CFG: begin
        read_data[`MW_SPI_CFG_DIV_LSB+:`MW_SPI_DIV_W] = spi_div_reg;
        read_data[`MW_SPI_CFG_CMD_LSB+:`MW_SPI_CMD_W] = spi_cmd_reg;
      end
      `MW_REG_MEDIAN_THRESH: read_data = median_thresh_reg;
      `MW_REG_SLEW_LIMIT:    read_data = slew_limit_reg;
      `MW_REG_PLL_K1:        read_data = pll_k1_reg;
      `MW_REG_PLL_K2:        read_data = pll_k2_reg;
      `MW_REG_PLL_K3:        read_data = pll_k3_reg;
      `MW_REG_FLL_K1:        read_data = fll_k1_reg;
      `MW_REG_FLL_K2:        read_data = fll_k2_reg;
      `MW_REG_DLL_K:         read_data = dll_k_reg;
      `MW_REG_LOCK_CFG:      read_data = lock_cfg_reg;
      `MW_REG_CN0_CFG:       read_data = cn0_cfg_reg;
      `MW_REG_NAV_RAW:       read_data[`MW_NCH-1:0] = nav_raw_reg;
      `MW_REG_FIFO_THRESH:   read_data[`MW_FIFO_LEVEL_W-1:0] = fifo_thresh_reg;
      default:               read_hit = 1'b0;
    endcase
  end

  // outputs to the units; zero widths and dividers act as one
  assign start_tick = start_tick_reg;
  assign shd_period_ms = period_reg;
  assign shd_cable_ps = cable_reg;
  assign shd_user_ps = user_reg;
  assign shd_width = (width_reg == {`MW_WIDTH_W{1'b0}}) ? {{(`MW_WIDTH_W - 1) {1'b0}}, 1'b1} : width_reg;
  assign shd_step = step_reg;
  assign shd_step_arm = step_arm_reg;

  assign cfg_spi_div = (spi_div_reg == {`MW_SPI_DIV_W{1'b0}}) ? {{(`MW_SPI_DIV_W - 1) {1'b0}}, 1'b1} : spi_div_reg;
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
  assign act_steer = act_steer_reg;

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
