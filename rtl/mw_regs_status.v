`include "mw_defs.vh"

module mw_regs_status (
    input wire clk,
    input wire rst_n,

    input  wire [`MW_APB_AW-1:0] read_addr,
    input  wire                  read_capture,
    output reg  [          31:0] read_data,
    output reg                   read_hit,

    input wire [`MW_TICK_W-1:0] tick,
    input wire                  running,

    input wire                       target_valid,
    input wire                       clamp_evt,
    input wire                       epoch_stb,
    input wire                       epoch_empty,
    input wire [`MW_PERIOD_MS_W-1:0] act_period_ms,
    input wire [               31:0] epoch_count,
    input wire [  `MW_CORR_PS_W-1:0] corr_ps,
    input wire [     `MW_TICK_W-1:0] edge_tick,
    input wire [               31:0] pps_count,
    input wire                       spi_busy,

    input wire [`MW_STEER_W-1:0] act_steer,
    input wire                   holdover,
    input wire [ `MW_RATE_W-1:0] disc_rate,
    input wire [ `MW_BIAS_W-1:0] stat_integ,
    input wire [ `MW_RATE_W-1:0] stat_drift,
    input wire [ `MW_BIAS_W-1:0] stat_bavg,
    input wire [  `MW_DAC_W-1:0] stat_dac_word,
    input wire                   sat_hi,
    input wire                   sat_lo,
    input wire [  `MW_NCO_W-1:0] carr_aid,
    input wire [  `MW_NCO_W-1:0] code_aid,

    input wire                  sol_done,
    input wire                  sol_valid,
    input wire [`MW_BIAS_W-1:0] sol_bias,
    input wire [`MW_BIAS_W-1:0] sol_raw_bias,
    input wire [`MW_BIAS_W-1:0] sol_toffs,
    input wire [   `MW_NCH-1:0] sol_used,
    input wire [  `MW_CH_W-1:0] sol_count,
    input wire [`MW_TICK_W-1:0] sol_tick,

    input wire                        m_pop_empty,
    input wire [                31:0] m_pop_data,
    input wire [`MW_FIFO_LEVEL_W-1:0] fifo_level,
    input wire [                31:0] fifo_drop_count
);

  // hardware-kept status
  reg clamp_reg;
  reg empty_reg;
  reg [31:0] sol_epochs_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      clamp_reg      <= 1'b0;
      empty_reg      <= 1'b0;
      sol_epochs_reg <= 32'd0;
    end else begin
      clamp_reg <= clamp_evt | (clamp_reg & ~target_valid);
      if (epoch_stb) begin
        empty_reg <= epoch_empty;
      end
      if (sol_done) begin
        sol_epochs_reg <= sol_epochs_reg + 32'd1;
      end
    end
  end

  // low-word snapshots
  reg [  `MW_TICK_W-33:0] tick_hi_reg;
  reg [  `MW_TICK_W-33:0] edge_hi_reg;
  reg [`MW_CORR_PS_W-1:0] corr_reg;
  reg [             31:0] integ_hi_reg;
  reg [             31:0] drift_hi_reg;
  reg [             31:0] bavg_hi_reg;
  reg [             31:0] rate_hi_reg;
  reg [             31:0] raw_bias_hi_reg;
  reg [             31:0] bias_hi_reg;
  reg [             31:0] toffs_hi_reg;
  reg [  `MW_TICK_W-33:0] sol_tick_hi_reg;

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
    end else if (read_capture) begin
      case (read_addr)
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
    tb_status_word[`MW_TBS_EMPTY] = empty_reg;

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

  // read mux; every register here is read-only
  always @(*) begin
    read_data = 32'd0;
    read_hit  = 1'b1;
    case (read_addr)
      `MW_REG_ID:      read_data = `MW_ID_VALUE;
      `MW_REG_STATUS:  read_data = status_word;
      `MW_REG_TICK_LO: read_data = tick[31:0];
      `MW_REG_TICK_HI: read_data[`MW_TICK_W-33:0] = tick_hi_reg;

      `MW_REG_CORR_PS: read_data = {{(32 - `MW_CORR_PS_W) {corr_reg[`MW_CORR_PS_W-1]}}, corr_reg};
      `MW_REG_EDGE_LO: read_data = edge_tick[31:0];
      `MW_REG_EDGE_HI: read_data[`MW_TICK_W-33:0] = edge_hi_reg;
      `MW_REG_PPS_COUNT: read_data = pps_count;
      `MW_REG_EPOCH_COUNT: read_data = epoch_count;
      `MW_REG_TB_STATUS: read_data = tb_status_word;

      `MW_REG_DAC_WORD:    read_data[`MW_DAC_W-1:0] = stat_dac_word;
      `MW_REG_DISC_STATUS: read_data = disc_status_word;
      `MW_REG_INTEG_LO:    read_data = stat_integ[31:0];
      `MW_REG_INTEG_HI:    read_data = integ_hi_reg;
      `MW_REG_DRIFT_LO:    read_data = stat_drift[31:0];
      `MW_REG_DRIFT_HI:    read_data = drift_hi_reg;
      `MW_REG_BAVG_LO:     read_data = stat_bavg[31:0];
      `MW_REG_BAVG_HI:     read_data = bavg_hi_reg;
      `MW_REG_RATE_LO:     read_data = disc_rate[31:0];
      `MW_REG_RATE_HI:     read_data = rate_hi_reg;
      `MW_REG_CARR_AID:    read_data = carr_aid;
      `MW_REG_CODE_AID:    read_data = code_aid;

      `MW_REG_RAW_BIAS_LO: read_data = sol_raw_bias[31:0];
      `MW_REG_RAW_BIAS_HI: read_data = raw_bias_hi_reg;
      `MW_REG_BIAS_LO:     read_data = sol_bias[31:0];
      `MW_REG_BIAS_HI:     read_data = bias_hi_reg;
      `MW_REG_TOFFS_LO:    read_data = sol_toffs[31:0];
      `MW_REG_TOFFS_HI:    read_data = toffs_hi_reg;
      `MW_REG_SOL_STATUS:  read_data = sol_status_word;
      `MW_REG_SOL_TICK_LO: read_data = sol_tick[31:0];
      `MW_REG_SOL_TICK_HI: read_data[`MW_TICK_W-33:0] = sol_tick_hi_reg;
      `MW_REG_SOL_COUNT:   read_data = sol_epochs_reg;

      `MW_REG_FIFO_DATA:  read_data = m_pop_empty ? 32'd0 : m_pop_data;
      `MW_REG_FIFO_LEVEL: read_data[`MW_FIFO_LEVEL_W-1:0] = fifo_level;
      `MW_REG_FIFO_DROPS: read_data = fifo_drop_count;

      default: read_hit = 1'b0;
    endcase
  end

endmodule
