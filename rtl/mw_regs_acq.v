`include "mw_defs.vh"

module mw_regs_acq (
    input wire clk,
    input wire rst_n,

    input wire                  write_en,
    input wire [`MW_APB_AW-1:0] write_addr,
    input wire [          31:0] write_data,

    input  wire [`MW_APB_AW-1:0] read_addr,
    input  wire                  read_capture,
    output reg  [          31:0] read_data,
    output wire                  read_hit,
    output wire                  read_only,
    output wire                  write_only,

    output wire                         acq_start,
    output wire                         acq_abort,
    output wire [         `MW_CH_W-1:0] cfg_ch,
    output wire [  `MW_ACQ_SCALE_W-1:0] cfg_scale,
    output wire [`MW_ACQ_ATTEMPT_W-1:0] cfg_attempts,
    output wire                         cfg_handover,
    output wire [        `MW_NCO_W-1:0] cfg_if,
    output wire [        `MW_NCO_W-1:0] cfg_dopp,
    output wire [ `MW_ACQ_THRESH_W-1:0] cfg_ratio,
    output wire [ `MW_ACQ_THRESH_W-1:0] cfg_dwell,

    input wire                         stat_busy,
    input wire                         stat_done,
    input wire                         stat_detected,
    input wire                         stat_aborted,
    input wire                         stat_handover,
    input wire                         stat_refused,
    input wire                         stat_ho_drop,
    input wire [`MW_ACQ_ATTEMPT_W-1:0] stat_attempts,
    input wire [  `MW_ACQ_STATE_W-1:0] stat_state,
    input wire [   `MW_ACQ_CELL_W-1:0] res_peak,
    input wire [   `MW_ACQ_CELL_W-1:0] res_second,
    input wire [  `MW_ACQ_PHASE_W-1:0] res_peak_phase,
    input wire [    `MW_ACQ_BIN_W-1:0] res_peak_bin,
    input wire [  `MW_ACQ_NOISE_W-1:0] res_noise,
    input wire [   `MW_ACQ_CELL_W-1:0] res_dwell_peak,
    input wire [  `MW_ACQ_PHASE_W-1:0] res_dwell_phase,
    input wire [   `MW_ACQ_DBIN_W-1:0] res_dwell_bin,
    input wire [       `MW_TICK_W-1:0] res_capt_tick,
    input wire [  `MW_ACQ_COUNT_W-1:0] res_clocks,

    input wire [ `MW_NCO_W-1:0] ho_carr,
    input wire [ `MW_NCO_W-1:0] ho_code,
    input wire [`MW_CHIP_W-1:0] ho_chip,
    input wire [ `MW_NCO_W-1:0] ho_frac,
    input wire [`MW_TICK_W-1:0] ho_tx_tick,
    input wire [`MW_TICK_W-1:0] ho_tick
);

  localparam [31:0] CFG_RESET = `MW_RST_ACQ_CFG;
  localparam HIGH_W = `MW_TICK_W - 32;
  localparam NOISE_HIGH_W = `MW_ACQ_NOISE_W - 32;

  reg [`MW_CH_W-1:0] ch_reg;
  reg [`MW_ACQ_SCALE_W-1:0] scale_reg;
  reg [`MW_ACQ_ATTEMPT_W-1:0] attempts_reg;
  reg handover_reg;
  reg [`MW_NCO_W-1:0] if_reg;
  reg [`MW_NCO_W-1:0] dopp_reg;
  reg [`MW_ACQ_THRESH_W-1:0] ratio_reg;
  reg [`MW_ACQ_THRESH_W-1:0] dwell_reg;
  reg [NOISE_HIGH_W-1:0] noise_hi_reg;
  reg [HIGH_W-1:0] capt_hi_reg;
  reg [HIGH_W-1:0] ho_start_hi_reg;
  reg [HIGH_W-1:0] ho_tx_hi_reg;

  // commands
  wire cmd_write = write_en & (write_addr == `MW_REG_ACQ_CMD);
  assign acq_start = cmd_write & write_data[`MW_ACQ_CMD_START];
  assign acq_abort = cmd_write & write_data[`MW_ACQ_CMD_ABORT];

  // configuration words
  always @(posedge clk) begin
    if (!rst_n) begin
      ch_reg       <= CFG_RESET[`MW_ACQ_CFG_CH_LSB+:`MW_CH_W];
      scale_reg    <= CFG_RESET[`MW_ACQ_CFG_SCALE_LSB+:`MW_ACQ_SCALE_W];
      attempts_reg <= CFG_RESET[`MW_ACQ_CFG_ATTEMPTS_LSB+:`MW_ACQ_ATTEMPT_W];
      handover_reg <= CFG_RESET[`MW_ACQ_CFG_HANDOVER];
      if_reg       <= `MW_RST_ACQ_IF;
      dopp_reg     <= {`MW_NCO_W{1'b0}};
      ratio_reg    <= `MW_RST_ACQ_RATIO;
      dwell_reg    <= `MW_RST_ACQ_DWELL;
    end else if (write_en) begin
      case (write_addr)
        `MW_REG_ACQ_CFG: begin
          ch_reg       <= write_data[`MW_ACQ_CFG_CH_LSB+:`MW_CH_W];
          scale_reg    <= write_data[`MW_ACQ_CFG_SCALE_LSB+:`MW_ACQ_SCALE_W];
          attempts_reg <= write_data[`MW_ACQ_CFG_ATTEMPTS_LSB+:`MW_ACQ_ATTEMPT_W];
          handover_reg <= write_data[`MW_ACQ_CFG_HANDOVER];
        end
        `MW_REG_ACQ_IF:    if_reg <= write_data;
        `MW_REG_ACQ_DOPP:  dopp_reg <= write_data;
        `MW_REG_ACQ_RATIO: ratio_reg <= write_data[`MW_ACQ_THRESH_W-1:0];
        `MW_REG_ACQ_DWELL: dwell_reg <= write_data[`MW_ACQ_THRESH_W-1:0];
        default:           ;
      endcase
    end
  end

  // low-word snapshots
  always @(posedge clk) begin
    if (!rst_n) begin
      noise_hi_reg    <= {NOISE_HIGH_W{1'b0}};
      capt_hi_reg     <= {HIGH_W{1'b0}};
      ho_start_hi_reg <= {HIGH_W{1'b0}};
      ho_tx_hi_reg    <= {HIGH_W{1'b0}};
    end else if (read_capture) begin
      case (read_addr)
        `MW_REG_ACQ_NOISE_LO:    noise_hi_reg <= res_noise[`MW_ACQ_NOISE_W-1:32];
        `MW_REG_ACQ_CAPT_LO:     capt_hi_reg <= res_capt_tick[`MW_TICK_W-1:32];
        `MW_REG_ACQ_HO_START_LO: ho_start_hi_reg <= ho_tick[`MW_TICK_W-1:32];
        `MW_REG_ACQ_HO_TX_LO:    ho_tx_hi_reg <= ho_tx_tick[`MW_TICK_W-1:32];
        default:                 ;
      endcase
    end
  end

  // read mux
  always @(*) begin
    read_data = 32'd0;
    case (read_addr)
      `MW_REG_ACQ_CFG: begin
        read_data[`MW_ACQ_CFG_CH_LSB+:`MW_CH_W] = ch_reg;
        read_data[`MW_ACQ_CFG_SCALE_LSB+:`MW_ACQ_SCALE_W] = scale_reg;
        read_data[`MW_ACQ_CFG_ATTEMPTS_LSB+:`MW_ACQ_ATTEMPT_W] = attempts_reg;
        read_data[`MW_ACQ_CFG_HANDOVER] = handover_reg;
      end
      `MW_REG_ACQ_IF:          read_data = if_reg;
      `MW_REG_ACQ_DOPP:        read_data = dopp_reg;
      `MW_REG_ACQ_RATIO:       read_data[`MW_ACQ_THRESH_W-1:0] = ratio_reg;
      `MW_REG_ACQ_DWELL:       read_data[`MW_ACQ_THRESH_W-1:0] = dwell_reg;
      `MW_REG_ACQ_STATUS: begin
        read_data[`MW_ACQ_ST_BUSY] = stat_busy;
        read_data[`MW_ACQ_ST_DONE] = stat_done;
        read_data[`MW_ACQ_ST_DETECTED] = stat_detected;
        read_data[`MW_ACQ_ST_ABORTED] = stat_aborted;
        read_data[`MW_ACQ_ST_HANDOVER] = stat_handover;
        read_data[`MW_ACQ_ST_REFUSED] = stat_refused;
        read_data[`MW_ACQ_ST_HO_DROP] = stat_ho_drop;
        read_data[`MW_ACQ_ST_ATTEMPTS_LSB+:`MW_ACQ_ATTEMPT_W] = stat_attempts;
        read_data[`MW_ACQ_ST_STATE_LSB+:`MW_ACQ_STATE_W] = stat_state;
      end
      `MW_REG_ACQ_PEAK:        read_data[`MW_ACQ_CELL_W-1:0] = res_peak;
      `MW_REG_ACQ_SECOND:      read_data[`MW_ACQ_CELL_W-1:0] = res_second;
      `MW_REG_ACQ_CELL: begin
        read_data[`MW_ACQ_PHASE_W-1:0] = res_peak_phase;
        read_data[`MW_ACQ_CELL_BIN_LSB+:`MW_ACQ_BIN_W] = res_peak_bin;
      end
      `MW_REG_ACQ_NOISE_LO:    read_data = res_noise[31:0];
      `MW_REG_ACQ_NOISE_HI:    read_data[NOISE_HIGH_W-1:0] = noise_hi_reg;
      `MW_REG_ACQ_DWELL_PEAK:  read_data[`MW_ACQ_CELL_W-1:0] = res_dwell_peak;
      `MW_REG_ACQ_DWELL_CELL: begin
        read_data[`MW_ACQ_PHASE_W-1:0] = res_dwell_phase;
        read_data[`MW_ACQ_CELL_BIN_LSB+:`MW_ACQ_DBIN_W] = res_dwell_bin;
      end
      `MW_REG_ACQ_CAPT_LO:     read_data = res_capt_tick[31:0];
      `MW_REG_ACQ_CAPT_HI:     read_data[HIGH_W-1:0] = capt_hi_reg;
      `MW_REG_ACQ_HO_CARR:     read_data = ho_carr;
      `MW_REG_ACQ_HO_CODE:     read_data = ho_code;
      `MW_REG_ACQ_HO_CHIP:     read_data[`MW_CHIP_W-1:0] = ho_chip;
      `MW_REG_ACQ_HO_FRAC:     read_data = ho_frac;
      `MW_REG_ACQ_HO_START_LO: read_data = ho_tick[31:0];
      `MW_REG_ACQ_HO_START_HI: read_data[HIGH_W-1:0] = ho_start_hi_reg;
      `MW_REG_ACQ_HO_TX_LO:    read_data = ho_tx_tick[31:0];
      `MW_REG_ACQ_HO_TX_HI:    read_data[HIGH_W-1:0] = ho_tx_hi_reg;
      `MW_REG_ACQ_CLOCKS:      read_data = res_clocks;
      default:                 ;
    endcase
  end

  // every word from the command to the clock count is mapped
  assign read_hit = (read_addr >= `MW_REG_ACQ_CMD) & (read_addr <= `MW_REG_ACQ_CLOCKS);
  assign write_only = (read_addr == `MW_REG_ACQ_CMD);
  assign read_only = (read_addr >= `MW_REG_ACQ_STATUS);

  assign cfg_ch = ch_reg;
  assign cfg_scale = scale_reg;
  assign cfg_attempts = attempts_reg;
  assign cfg_handover = handover_reg;
  assign cfg_if = if_reg;
  assign cfg_dopp = dopp_reg;
  assign cfg_ratio = ratio_reg;
  assign cfg_dwell = dwell_reg;

endmodule
