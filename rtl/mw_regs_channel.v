`include "mw_defs.vh"

module mw_regs_channel (
    input wire clk,
    input wire rst_n,

    input wire        write_en,
    input wire [ 7:0] write_offset,
    input wire [31:0] write_data,

    input  wire [ 7:0] read_offset,
    output reg  [31:0] read_data,

    input wire        resid_capture,
    input wire [31:0] resid_hi,

    input wire                 running,
    input wire                 lagged,
    input wire                 lock,
    input wire                 fll,
    input wire                 bitsync,
    input wire [`MW_GEN_W-1:0] gen,
    input wire [`MW_CN0_W-1:0] cn0,
    input wire                 start_err_evt,
    input wire                 deadline_evt,
    input wire                 overrun_evt,
    input wire                 ho_drop_evt,
    input wire                 txc_refuse_evt,
    input wire                 pred_committed,

    output wire                    enable,
    output wire [   `MW_NCO_W-1:0] init_carr,
    output wire [   `MW_NCO_W-1:0] init_code,
    output wire [  `MW_CHIP_W-1:0] init_chip,
    output wire [   `MW_NCO_W-1:0] init_frac,
    output wire [  `MW_TICK_W-1:0] init_tx_tick,
    output wire [  `MW_TICK_W-1:0] init_start_tick,
    output wire [`MW_WEIGHT_W-1:0] weight,
    output wire [  `MW_STEP_W-1:0] txcorr
);

  reg enable_reg;
  reg [`MW_NCO_W-1:0] carr_reg;
  reg [`MW_NCO_W-1:0] code_reg;
  reg [`MW_CHIP_W-1:0] chip_reg;
  reg [`MW_NCO_W-1:0] frac_reg;
  reg [`MW_TICK_W-1:0] tx_tick_reg;
  reg [`MW_TICK_W-1:0] start_tick_reg;
  reg [`MW_WEIGHT_W-1:0] weight_reg;
  reg [`MW_STEP_W-1:0] txcorr_reg;
  reg start_err_reg;
  reg deadline_reg;
  reg overrun_reg;
  reg ho_drop_reg;
  reg txc_refuse_reg;
  reg [31:0] resid_hi_reg;

  wire start_cmd = write_en & (write_offset == `MW_CH_CMD) & write_data[`MW_CMD_START];

  // configuration words
  always @(posedge clk) begin
    if (!rst_n) begin
      enable_reg     <= 1'b0;
      carr_reg       <= {`MW_NCO_W{1'b0}};
      code_reg       <= {`MW_NCO_W{1'b0}};
      chip_reg       <= {`MW_CHIP_W{1'b0}};
      frac_reg       <= {`MW_NCO_W{1'b0}};
      tx_tick_reg    <= {`MW_TICK_W{1'b0}};
      start_tick_reg <= {`MW_TICK_W{1'b0}};
      weight_reg     <= `MW_RST_WEIGHT;
      txcorr_reg     <= {`MW_STEP_W{1'b0}};
    end else if (write_en) begin
      case (write_offset)
        `MW_CH_CTRL:          enable_reg <= write_data[`MW_CH_CTRL_ENABLE];
        `MW_CH_INIT_CARR:     carr_reg <= write_data;
        `MW_CH_INIT_CODE:     code_reg <= write_data;
        `MW_CH_INIT_CHIP:     chip_reg <= write_data[`MW_CHIP_W-1:0];
        `MW_CH_INIT_FRAC:     frac_reg <= write_data;
        `MW_CH_INIT_TX_LO:    tx_tick_reg[31:0] <= write_data;
        `MW_CH_INIT_TX_HI:    tx_tick_reg[`MW_TICK_W-1:32] <= write_data[`MW_TICK_W-33:0];
        `MW_CH_INIT_START_LO: start_tick_reg[31:0] <= write_data;
        `MW_CH_INIT_START_HI: start_tick_reg[`MW_TICK_W-1:32] <= write_data[`MW_TICK_W-33:0];
        `MW_CH_WEIGHT:        weight_reg <= write_data[`MW_WEIGHT_W-1:0];
        `MW_CH_TXCORR:        txcorr_reg <= write_data;
        default:              ;
      endcase
    end
  end

  // sticky status, cleared by a start command; an event in that clock wins
  always @(posedge clk) begin
    if (!rst_n) begin
      start_err_reg <= 1'b0;
      deadline_reg <= 1'b0;
      overrun_reg <= 1'b0;
      ho_drop_reg <= 1'b0;
      txc_refuse_reg <= 1'b0;
    end else begin
      start_err_reg <= start_err_evt | (start_err_reg & ~start_cmd);
      deadline_reg <= deadline_evt | (deadline_reg & ~start_cmd);
      overrun_reg <= overrun_evt | (overrun_reg & ~start_cmd);
      ho_drop_reg <= ho_drop_evt | (ho_drop_reg & ~start_cmd);
      txc_refuse_reg <= txc_refuse_evt | (txc_refuse_reg & ~start_cmd);
    end
  end

  // residual high-word snapshot
  always @(posedge clk) begin
    if (!rst_n) begin
      resid_hi_reg <= 32'd0;
    end else if (resid_capture) begin
      resid_hi_reg <= resid_hi;
    end
  end

  // status word
  wire [31:0] status_word;
  assign status_word[`MW_CHS_RUNNING] = running;
  assign status_word[`MW_CHS_LOCK] = lock;
  assign status_word[`MW_CHS_FLL] = fll;
  assign status_word[`MW_CHS_BITSYNC] = bitsync;
  assign status_word[`MW_CHS_GEN_LSB+:`MW_GEN_W] = gen;
  assign status_word[`MW_CHS_START_ERR] = start_err_reg;
  assign status_word[`MW_CHS_DEADLINE] = deadline_reg;
  assign status_word[`MW_CHS_OVERRUN] = overrun_reg;
  assign status_word[`MW_CHS_HO_DROP] = ho_drop_reg;
  assign status_word[`MW_CHS_PRED] = pred_committed;
  assign status_word[`MW_CHS_TXC_REFUSED] = txc_refuse_reg;
  assign status_word[`MW_CHS_LAGGED] = lagged;
  assign status_word[31:`MW_CHS_LAGGED+1] = {(31 - `MW_CHS_LAGGED) {1'b0}};

  // read mux of the words held here
  always @(*) begin
    read_data = 32'd0;
    case (read_offset)
      `MW_CH_CTRL:          read_data[`MW_CH_CTRL_ENABLE] = enable_reg;
      `MW_CH_INIT_CARR:     read_data = carr_reg;
      `MW_CH_INIT_CODE:     read_data = code_reg;
      `MW_CH_INIT_CHIP:     read_data[`MW_CHIP_W-1:0] = chip_reg;
      `MW_CH_INIT_FRAC:     read_data = frac_reg;
      `MW_CH_INIT_TX_LO:    read_data = tx_tick_reg[31:0];
      `MW_CH_INIT_TX_HI:    read_data[`MW_TICK_W-33:0] = tx_tick_reg[`MW_TICK_W-1:32];
      `MW_CH_INIT_START_LO: read_data = start_tick_reg[31:0];
      `MW_CH_INIT_START_HI: read_data[`MW_TICK_W-33:0] = start_tick_reg[`MW_TICK_W-1:32];
      `MW_CH_STATUS:        read_data = status_word;
      `MW_CH_CN0:           read_data[`MW_CN0_W-1:0] = cn0;
      `MW_CH_WEIGHT:        read_data[`MW_WEIGHT_W-1:0] = weight_reg;
      `MW_CH_RESID_HI:      read_data = resid_hi_reg;
      `MW_CH_TXCORR:        read_data = txcorr_reg;
      default:              ;
    endcase
  end

  assign enable          = enable_reg;
  assign init_carr       = carr_reg;
  assign init_code       = code_reg;
  assign init_chip       = chip_reg;
  assign init_frac       = frac_reg;
  assign init_tx_tick    = tx_tick_reg;
  assign init_start_tick = start_tick_reg;
  assign weight          = weight_reg;
  assign txcorr          = txcorr_reg;

endmodule
