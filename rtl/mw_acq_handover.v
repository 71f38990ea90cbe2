`include "mw_defs.vh"

module mw_acq_handover (
    input wire clk,
    input wire rst_n,

    input wire                  smp_valid,
    input wire [`MW_TICK_W-1:0] tick,
    input wire                  tstep_stb,
    input wire [`MW_STEP_W-1:0] tstep_ticks,

    input wire [`MW_NCH-1:0] ch_enable,
    input wire               host_start_valid,
    input wire [        3:0] host_start_ch,
    input wire               host_code_wr,
    input wire [        3:0] host_code_ch,

    input wire       start_ok,
    input wire       idle,
    input wire [3:0] ch,
    input wire       dwell_prop_go,
    input wire       ho_sample,
    input wire       ho_prop,
    input wire [2:0] step,
    input wire       ho_record,

    input wire [`MW_ACQ_COUNT_W-1:0] cap_start_count,
    input wire [`MW_ACQ_COUNT_W-1:0] smp_count,
    input wire [`MW_ACQ_PHASE_W-1:0] peak_phase,
    input wire [`MW_ACQ_PHASE_W-1:0] dwell_phase,
    input wire [  `MW_ACQ_BIN_W-1:0] dwell_tag,
    input wire [               31:0] dopp_peak,
    input wire [               31:0] dopp_low,

    output wire [`MW_ACQ_PHASE_W-1:0] prop_k,
    output wire [`MW_ACQ_COUNT_W-1:0] prop_m,
    output wire [               31:0] prop_dopp,
    output wire [     `MW_TICK_W-1:0] prop_start_tick,
    input  wire [                9:0] prop_chip,
    input  wire [               31:0] prop_frac,
    input  wire [               31:0] prop_carr_word,
    input  wire [               31:0] prop_code_word,
    input  wire [     `MW_TICK_W-1:0] prop_tx_tick,

    output wire                  touched,
    output wire                  m_ho_valid,
    output wire [           3:0] m_ho_ch,
    output wire [          31:0] m_ho_carr,
    output wire [          31:0] m_ho_code,
    output wire [           9:0] m_ho_chip,
    output wire [          31:0] m_ho_frac,
    output wire [`MW_TICK_W-1:0] m_ho_tx_tick,
    output wire [`MW_TICK_W-1:0] m_ho_tick,
    output wire [   `MW_NCH-1:0] ho_drop_evt
);

  localparam PHASE_W = `MW_ACQ_PHASE_W;
  localparam BIN_W = `MW_ACQ_BIN_W;
  localparam TICK_W = `MW_TICK_W;
  localparam TSTEP_W = `MW_STEP_W;
  localparam STEP_W = 3;
  localparam [31:0] BIN_STEP = `MW_ACQ_BIN_STEP;
  localparam [31:0] TWO_STEPS = 2 * `MW_ACQ_BIN_STEP;
  localparam [31:0] HO_LEAD = `MW_ACQ_HO_LEAD;
  localparam [`MW_TICK_W-1:0] HO_START = 5 * `MW_ACQ_HO_LEAD;
  localparam NCH = `MW_NCH;

  // handover steps
  localparam [STEP_W-1:0] STEP_HO_LOW = 3'd0;
  localparam [STEP_W-1:0] STEP_HO_HIGH = 3'd1;

  // sample and propagation request
  reg [TICK_W-1:0] ho_tick_reg;
  reg [TICK_W-1:0] ho_shift_reg;
  reg [31:0] ho_count_reg;
  reg [31:0] dwell_dopp_reg;
  reg [PHASE_W-1:0] prop_k_reg;
  reg [31:0] prop_m_reg;
  reg [31:0] prop_dopp_reg;
  reg [TICK_W-1:0] prop_tick_reg;

  // record
  reg ho_valid_reg;
  reg [3:0] ho_ch_reg;
  reg [31:0] ho_carr_reg;
  reg [31:0] ho_code_reg;
  reg [9:0] ho_chip_reg;
  reg [31:0] ho_frac_reg;
  reg [TICK_W-1:0] ho_tx_reg;
  reg [TICK_W-1:0] ho_start_reg;
  reg touched_reg;
  reg [NCH-1:0] ho_drop_reg;

  // handover sample, operands and record
  wire [31:0] tag_dopp = (dwell_tag == {BIN_W{1'b0}}) ? 32'd0 :
                         (dwell_tag == {{(BIN_W - 1) {1'b0}}, 1'b1}) ? BIN_STEP : TWO_STEPS;

  // time steps from the handover sample up to the record move the start tick
  // but not the transmit-epoch tick
  wire [TICK_W-1:0] step_now = tstep_stb ?
      {{(TICK_W - TSTEP_W) {tstep_ticks[TSTEP_W-1]}}, tstep_ticks} : {TICK_W{1'b0}};
  wire [TICK_W-1:0] ho_shift_next = ho_shift_reg + step_now;

  // target touched by the host since the start
  wire [NCH-1:0] target;
  genvar c;
  generate
    for (c = 0; c < NCH; c = c + 1) begin : g_target
      localparam integer CH_VALUE = c;
      assign target[c] = ch == CH_VALUE[3:0];
    end
  endgenerate

  wire touch_start = host_start_valid && host_start_ch == ch;
  wire touch_enable = |(target & ~ch_enable);
  wire touch_code = host_code_wr && host_code_ch == ch;
  wire touch = touch_start || touch_enable || touch_code;

  assign touched = touched_reg || touch;

  always @(posedge clk) begin
    if (!rst_n) begin
      touched_reg <= 1'b0;
    end else if (start_ok) begin
      touched_reg <= 1'b0;
    end else if (!idle && touch) begin
      touched_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ho_tick_reg    <= {TICK_W{1'b0}};
      ho_shift_reg   <= {TICK_W{1'b0}};
      ho_count_reg   <= 32'd0;
      dwell_dopp_reg <= 32'd0;
      prop_k_reg     <= {PHASE_W{1'b0}};
      prop_m_reg     <= 32'd0;
      prop_dopp_reg  <= 32'd0;
      prop_tick_reg  <= {TICK_W{1'b0}};
    end else begin
      if (dwell_prop_go) begin
        prop_k_reg    <= peak_phase;
        prop_m_reg    <= cap_start_count;
        prop_dopp_reg <= dopp_peak;
      end
      if (ho_sample && smp_valid) begin
        ho_tick_reg  <= tick;
        ho_shift_reg <= step_now;
        ho_count_reg <= smp_count;
      end else if (ho_prop) begin
        ho_shift_reg <= ho_shift_next;
      end
      if (ho_prop) begin
        case (step)
          STEP_HO_LOW: begin
            prop_tick_reg  <= ho_tick_reg + HO_START;
            prop_m_reg     <= ho_count_reg + HO_LEAD;
            prop_k_reg     <= dwell_phase;
            dwell_dopp_reg <= dopp_low + tag_dopp;
          end
          STEP_HO_HIGH: begin
            prop_dopp_reg <= dwell_dopp_reg;
          end
          default: begin
          end
        endcase
      end
    end
  end

  assign prop_k          = prop_k_reg;
  assign prop_m          = prop_m_reg;
  assign prop_dopp       = prop_dopp_reg;
  assign prop_start_tick = prop_tick_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ho_valid_reg <= 1'b0;
      ho_ch_reg    <= 4'd0;
      ho_carr_reg  <= 32'd0;
      ho_code_reg  <= 32'd0;
      ho_chip_reg  <= 10'd0;
      ho_frac_reg  <= 32'd0;
      ho_tx_reg    <= {TICK_W{1'b0}};
      ho_start_reg <= {TICK_W{1'b0}};
      ho_drop_reg  <= {NCH{1'b0}};
    end else begin
      ho_valid_reg <= 1'b0;
      ho_drop_reg  <= {NCH{1'b0}};
      if (ho_record) begin
        if (touched) begin
          ho_drop_reg <= target;
        end else begin
          ho_valid_reg <= 1'b1;
        end
        ho_ch_reg    <= ch;
        ho_carr_reg  <= prop_carr_word;
        ho_code_reg  <= prop_code_word;
        ho_chip_reg  <= prop_chip;
        ho_frac_reg  <= prop_frac;
        ho_tx_reg    <= prop_tx_tick;
        ho_start_reg <= prop_tick_reg + ho_shift_next;
      end
    end
  end

  assign m_ho_valid   = ho_valid_reg;
  assign m_ho_ch      = ho_ch_reg;
  assign m_ho_carr    = ho_carr_reg;
  assign m_ho_code    = ho_code_reg;
  assign m_ho_chip    = ho_chip_reg;
  assign m_ho_frac    = ho_frac_reg;
  assign m_ho_tx_tick = ho_tx_reg;
  assign m_ho_tick    = ho_start_reg;
  assign ho_drop_evt  = ho_drop_reg;

endmodule
