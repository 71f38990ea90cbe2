`include "mw_defs.vh"

module mw_regs_windows (
    input wire clk,
    input wire rst_n,

    input wire                write_en,
    input wire [`MW_CH_W-1:0] write_ch,
    input wire [         7:0] write_offset,
    input wire [        31:0] write_data,

    input  wire                read_capture,
    input  wire [`MW_CH_W-1:0] read_ch,
    input  wire [         7:0] read_offset,
    output reg  [        31:0] read_data,
    output reg                 read_only,
    output reg                 write_only,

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
    output wire [            `MW_CH_W-1:0] res_rd_ch,
    input  wire [          `MW_BIAS_W-1:0] res_rd_data,
    input  wire [    `MW_RES_STATUS_W-1:0] res_rd_status,

    input wire [          `MW_NCH-1:0] ch_lock,
    input wire [          `MW_NCH-1:0] ch_fll,
    input wire [          `MW_NCH-1:0] ch_bitsync,
    input wire [`MW_NCH*`MW_CN0_W-1:0] ch_cn0,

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

    input wire [          `MW_NCH-1:0] ch_running,
    input wire [          `MW_NCH-1:0] ch_lagged,
    input wire [`MW_NCH*`MW_GEN_W-1:0] ch_gen,
    input wire [          `MW_NCH-1:0] start_err_evt,
    input wire [          `MW_NCH-1:0] deadline_evt,
    input wire [          `MW_NCH-1:0] overrun_evt,
    input wire [          `MW_NCH-1:0] ho_drop_evt,
    input wire [          `MW_NCH-1:0] txc_refuse_evt
);

  localparam CH_SLOTS = 1 << `MW_CH_W;
  localparam CH_SPARE = CH_SLOTS - `MW_NCH;

  wire cmd_write = write_en & (write_offset == `MW_CH_CMD);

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

  assign ch_read_data[CH_SLOTS*32-1:`MW_NCH*32] = {(CH_SPARE * 32) {1'b0}};
  assign ch_init_carr[CH_SLOTS*`MW_NCO_W-1:`MW_NCH*`MW_NCO_W] = {(CH_SPARE * `MW_NCO_W) {1'b0}};
  assign ch_init_code[CH_SLOTS*`MW_NCO_W-1:`MW_NCH*`MW_NCO_W] = {(CH_SPARE * `MW_NCO_W) {1'b0}};
  assign ch_init_chip[CH_SLOTS*`MW_CHIP_W-1:`MW_NCH*`MW_CHIP_W] = {(CH_SPARE * `MW_CHIP_W) {1'b0}};
  assign ch_init_frac[CH_SLOTS*`MW_NCO_W-1:`MW_NCH*`MW_NCO_W] = {(CH_SPARE * `MW_NCO_W) {1'b0}};
  assign ch_init_tx_tick[CH_SLOTS*`MW_TICK_W-1:`MW_NCH*`MW_TICK_W] = {(CH_SPARE * `MW_TICK_W) {1'b0}};
  assign ch_init_start_tick[CH_SLOTS*`MW_TICK_W-1:`MW_NCH*`MW_TICK_W] = {(CH_SPARE * `MW_TICK_W) {1'b0}};
  assign ch_txcorr[CH_SLOTS*`MW_STEP_W-1:`MW_NCH*`MW_STEP_W] = {(CH_SPARE * `MW_STEP_W) {1'b0}};

  genvar ch;
  generate
    for (ch = 0; ch < `MW_NCH; ch = ch + 1) begin : g_ch
      mw_regs_channel u_channel (
          .clk(clk),
          .rst_n(rst_n),
          .write_en(write_en & (write_ch == ch)),
          .write_offset(write_offset),
          .write_data(write_data),
          .read_offset(read_offset),
          .read_data(ch_read_data[ch*32+:32]),
          .resid_capture(read_capture & (read_ch == ch) & (read_offset == `MW_CH_RESID_LO)),
          .resid_hi(res_rd_data[`MW_BIAS_W-1:32]),
          .running(ch_running[ch]),
          .lagged(ch_lagged[ch]),
          .lock(ch_lock[ch]),
          .fll(ch_fll[ch]),
          .bitsync(ch_bitsync[ch]),
          .gen(ch_gen[ch*`MW_GEN_W+:`MW_GEN_W]),
          .cn0(ch_cn0[ch*`MW_CN0_W+:`MW_CN0_W]),
          .start_err_evt(start_err_evt[ch]),
          .deadline_evt(deadline_evt[ch]),
          .overrun_evt(overrun_evt[ch]),
          .ho_drop_evt(ho_drop_evt[ch]),
          .txc_refuse_evt(txc_refuse_evt[ch]),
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

  // read mux and decode
  always @(*) begin
    read_data  = ch_read_data[read_ch*32+:32];
    read_only  = 1'b0;
    write_only = 1'b0;
    if (is_pred(read_offset)) begin
      read_data = m_pred_rdata;
    end
    case (read_offset)
      `MW_CH_CMD: write_only = 1'b1;
      `MW_CH_STATUS, `MW_CH_CN0, `MW_CH_RESID_HI: read_only = 1'b1;
      `MW_CH_RESID_LO: begin
        read_data = res_rd_data[31:0];
        read_only = 1'b1;
      end
      `MW_CH_RESID_STATUS: begin
        read_data = {{(32 - `MW_RES_STATUS_W) {1'b0}}, res_rd_status};
        read_only = 1'b1;
      end
      default: ;
    endcase
  end

  assign m_pred_rd_ch     = read_ch;
  assign m_pred_rd_field  = pred_field(read_offset);
  assign res_rd_ch        = read_ch;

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
  assign m_txc_gen        = write_data[`MW_CMD_GEN_LSB+:`MW_GEN_W];
  assign m_txc_ticks      = ch_txcorr[write_ch*`MW_STEP_W+:`MW_STEP_W];

  // prediction staging writes
  assign m_pred_wr        = write_en & is_pred(write_offset);
  assign m_pred_ch        = write_ch;
  assign m_pred_field     = pred_field(write_offset);
  assign m_pred_wdata     = write_data;

endmodule
