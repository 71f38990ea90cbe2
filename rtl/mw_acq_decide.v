`include "mw_defs.vh"

module mw_acq_decide #(
    parameter GROUPS = `MW_ACQ_GROUPS,
    parameter BINS   = `MW_ACQ_BINS
) (
    input wire clk,
    input wire rst_n,

    input wire attempt_clear,
    input wire enter_passes,
    input wire peak_window,
    input wire main_collected,
    input wire dwell_collect,
    input wire peak_test,
    input wire dwell_test,
    input wire [2:0] step,

    input wire [`MW_ACQ_THRESH_W-1:0] ratio,
    input wire [`MW_ACQ_THRESH_W-1:0] dwell,
    input wire [                31:0] dopp_base,

    input wire                       peak_done,
    input wire [ `MW_ACQ_CELL_W-1:0] peak_value,
    input wire [`MW_ACQ_PHASE_W-1:0] peak_phase,
    input wire [  `MW_ACQ_BIN_W-1:0] peak_bin,
    input wire [ `MW_ACQ_CELL_W-1:0] second_value,
    input wire [`MW_ACQ_NOISE_W-1:0] noise_sum,

    input wire [ `MW_ACQ_TAP_W-1:0] m_max_tap,
    input wire [ `MW_ACQ_PHASE_W:0] m_max_phase,
    input wire [`MW_ACQ_CELL_W-1:0] m_max_value,
    input wire [ `MW_ACQ_BIN_W-1:0] m_max_tag,

    output wire        peak_seen,
    output wire        decide_pass,
    output wire [31:0] dopp_peak,
    output wire [31:0] dopp_low,

    output wire [  `MW_ACQ_BIN_W-1:0] dwell_tag,
    output wire [ `MW_ACQ_CELL_W-1:0] res_peak,
    output wire [ `MW_ACQ_CELL_W-1:0] res_second,
    output wire [`MW_ACQ_PHASE_W-1:0] res_peak_phase,
    output wire [  `MW_ACQ_BIN_W-1:0] res_peak_bin,
    output wire [`MW_ACQ_NOISE_W-1:0] res_noise,
    output wire [ `MW_ACQ_CELL_W-1:0] res_dwell_peak,
    output wire [`MW_ACQ_PHASE_W-1:0] res_dwell_phase,
    output wire [ `MW_ACQ_DBIN_W-1:0] res_dwell_bin
);

  localparam PHASE_W = `MW_ACQ_PHASE_W;
  localparam BIN_W = `MW_ACQ_BIN_W;
  localparam DBIN_W = `MW_ACQ_DBIN_W;
  localparam CELL_W = `MW_ACQ_CELL_W;
  localparam NOISE_W = `MW_ACQ_NOISE_W;
  localparam THR_W = `MW_ACQ_THRESH_W;
  localparam STEP_W = 3;
  localparam CMP_W = 64;
  localparam integer K = (GROUPS == 16) ? `MW_ACQ_PHASES : `MW_ACQ_TAPS * GROUPS;
  localparam integer N = K * BINS;
  localparam N_W = 16;
  localparam [N_W-1:0] CELLS = N[N_W-1:0];
  localparam [31:0] BIN_STEP = `MW_ACQ_BIN_STEP;
  localparam [PHASE_W:0] PHASES = `MW_ACQ_PHASES;
  localparam [`MW_ACQ_TAP_W-1:0] TAP_LOW = 7'd63;
  localparam [`MW_ACQ_TAP_W-1:0] TAP_MID = 7'd64;
  localparam [`MW_ACQ_TAP_W-1:0] TAP_HIGH = 7'd65;

  // decision steps
  localparam [STEP_W-1:0] STEP_PRODUCT_LOW = 3'd0;
  localparam [STEP_W-1:0] STEP_PRODUCT_HIGH = 3'd1;
  localparam [STEP_W-1:0] STEP_SUM_LOW = 3'd2;
  localparam [STEP_W-1:0] STEP_SUM_HIGH = 3'd3;
  localparam [STEP_W-1:0] STEP_COMPARE = 3'd4;

  // main results
  reg [CELL_W-1:0] peak_reg;
  reg [CELL_W-1:0] second_reg;
  reg [PHASE_W-1:0] peak_phase_reg;
  reg [BIN_W-1:0] peak_bin_reg;
  reg [NOISE_W-1:0] noise_reg;
  reg peak_seen_reg;

  // dwell results
  reg [CELL_W-1:0] dwell_value_reg;
  reg [PHASE_W:0] dwell_raw_reg;
  reg [BIN_W-1:0] dwell_tag_reg;
  reg [CELL_W-1:0] dwell_peak_reg;
  reg [PHASE_W-1:0] dwell_phase_reg;
  reg [DBIN_W-1:0] dwell_bin_reg;

  // decision datapath
  reg [CMP_W-1:0] lhs_reg;
  reg [CMP_W-1:0] rhs_reg;
  reg [40:0] part_low_reg;
  reg [40:0] product_reg;
  reg [17:0] mid_reg;
  reg high_gt_reg;
  reg high_eq_reg;
  reg low_gt_reg;
  reg low_eq_reg;
  reg [31:0] bin_offset_reg;
  reg [31:0] dopp_peak_reg;
  reg [31:0] dopp_low_reg;

  assign decide_pass = peak_test ? (high_gt_reg || high_eq_reg && (low_gt_reg || low_eq_reg))
                                 : (high_gt_reg || high_eq_reg && low_gt_reg);

  // dwell phase reduced modulo the phase count
  wire [PHASE_W-1:0] dwell_wrapped = dwell_raw_reg[PHASE_W-1:0] - PHASES[PHASE_W-1:0];
  wire [PHASE_W-1:0] dwell_phase = (dwell_raw_reg >= PHASES) ? dwell_wrapped : dwell_raw_reg[PHASE_W-1:0];
  wire [DBIN_W-1:0] dwell_bin = {1'b0, peak_bin_reg} + {1'b0, dwell_tag_reg} - {{(DBIN_W - 1) {1'b0}}, 1'b1};

  // results of each attempt
  wire dwell_low_in = dwell_collect && m_max_tap == TAP_LOW;
  wire dwell_higher_in = dwell_collect && (m_max_tap == TAP_MID || m_max_tap == TAP_HIGH) &&
                         m_max_value > dwell_value_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      peak_reg        <= {CELL_W{1'b0}};
      second_reg      <= {CELL_W{1'b0}};
      peak_phase_reg  <= {PHASE_W{1'b0}};
      peak_bin_reg    <= {BIN_W{1'b0}};
      noise_reg       <= {NOISE_W{1'b0}};
      peak_seen_reg   <= 1'b0;
      dwell_value_reg <= {CELL_W{1'b0}};
      dwell_raw_reg   <= {(PHASE_W + 1) {1'b0}};
      dwell_tag_reg   <= {BIN_W{1'b0}};
      dwell_peak_reg  <= {CELL_W{1'b0}};
      dwell_phase_reg <= {PHASE_W{1'b0}};
      dwell_bin_reg   <= {DBIN_W{1'b0}};
    end else if (attempt_clear) begin
      peak_reg        <= {CELL_W{1'b0}};
      second_reg      <= {CELL_W{1'b0}};
      peak_phase_reg  <= {PHASE_W{1'b0}};
      peak_bin_reg    <= {BIN_W{1'b0}};
      noise_reg       <= {NOISE_W{1'b0}};
      peak_seen_reg   <= 1'b0;
      dwell_value_reg <= {CELL_W{1'b0}};
      dwell_peak_reg  <= {CELL_W{1'b0}};
      dwell_phase_reg <= {PHASE_W{1'b0}};
      dwell_bin_reg   <= {DBIN_W{1'b0}};
    end else begin
      if (enter_passes) begin
        peak_seen_reg <= 1'b0;
      end else if (peak_done && peak_window) begin
        peak_seen_reg  <= 1'b1;
        peak_reg       <= peak_value;
        second_reg     <= second_value;
        peak_phase_reg <= peak_phase;
        peak_bin_reg   <= peak_bin;
      end
      if (main_collected) begin
        noise_reg <= noise_sum;
      end
      if (dwell_low_in || dwell_higher_in) begin
        dwell_value_reg <= m_max_value;
        dwell_raw_reg   <= m_max_phase;
        dwell_tag_reg   <= m_max_tag;
      end
      if (dwell_test && step == STEP_PRODUCT_LOW) begin
        dwell_peak_reg  <= dwell_value_reg;
        dwell_phase_reg <= dwell_phase;
        dwell_bin_reg   <= dwell_bin;
      end
    end
  end

  // peak test P 256 >= ratio Q, dwell test V N 256 > dwell noise
  wire testing = peak_test || dwell_test;

  // one multiplier for ratio Q, the halves of dwell noise and V N
  reg [THR_W-1:0] factor;
  reg [CELL_W-1:0] operand;
  wire [40:0] product = factor * operand;

  always @(*) begin
    factor  = ratio;
    operand = {CELL_W{1'b0}};
    if (!dwell_test) begin
      if (step == STEP_PRODUCT_LOW) begin
        operand = second_reg;
      end
    end else if (step == STEP_PRODUCT_LOW) begin
      factor  = dwell;
      operand = {1'b0, noise_reg[23:0]};
    end else if (step == STEP_PRODUCT_HIGH) begin
      factor  = dwell;
      operand = {1'b0, noise_reg[47:24]};
    end else begin
      factor  = CELLS;
      operand = dwell_value_reg;
    end
  end

  wire [31:0] bin_offset = {{(32 - BIN_W) {1'b0}}, peak_bin_reg} * BIN_STEP;

  always @(posedge clk) begin
    if (!rst_n) begin
      lhs_reg        <= {CMP_W{1'b0}};
      rhs_reg        <= {CMP_W{1'b0}};
      part_low_reg   <= 41'd0;
      product_reg    <= 41'd0;
      mid_reg        <= 18'd0;
      high_gt_reg    <= 1'b0;
      high_eq_reg    <= 1'b0;
      low_gt_reg     <= 1'b0;
      low_eq_reg     <= 1'b0;
      bin_offset_reg <= 32'd0;
      dopp_peak_reg  <= 32'd0;
      dopp_low_reg   <= 32'd0;
    end else if (testing) begin
      case (step)
        STEP_PRODUCT_LOW: begin
          product_reg <= product;
          if (!dwell_test) begin
            lhs_reg        <= {{(CMP_W - CELL_W - 8) {1'b0}}, peak_reg, 8'd0};
            bin_offset_reg <= bin_offset;
          end
        end
        STEP_PRODUCT_HIGH: begin
          part_low_reg  <= product_reg;
          product_reg   <= product;
          dopp_peak_reg <= dwell_test ? dopp_peak_reg : dopp_base + bin_offset_reg;
        end
        STEP_SUM_LOW: begin
          mid_reg      <= {2'b00, product_reg[15:0]} + {1'b0, part_low_reg[40:24]};
          dopp_low_reg <= dwell_test ? dopp_low_reg : dopp_peak_reg - BIN_STEP;
          if (dwell_test) begin
            lhs_reg <= {{(CMP_W - 49) {1'b0}}, product, 8'd0};
          end
        end
        STEP_SUM_HIGH: begin
          rhs_reg <= {
            product_reg[39:16] + {22'd0, mid_reg[17:16]}, mid_reg[15:0], part_low_reg[23:0]
          };
        end
        STEP_COMPARE: begin
          high_gt_reg <= lhs_reg[63:32] > rhs_reg[63:32];
          high_eq_reg <= lhs_reg[63:32] == rhs_reg[63:32];
          low_gt_reg  <= lhs_reg[31:0] > rhs_reg[31:0];
          low_eq_reg  <= lhs_reg[31:0] == rhs_reg[31:0];
        end
        default: begin
        end
      endcase
    end
  end

  assign peak_seen = peak_seen_reg;
  assign dopp_peak = dopp_peak_reg;
  assign dopp_low = dopp_low_reg;
  assign dwell_tag = dwell_tag_reg;

  assign res_peak = peak_reg;
  assign res_second = second_reg;
  assign res_peak_phase = peak_phase_reg;
  assign res_peak_bin = peak_bin_reg;
  assign res_noise = noise_reg;
  assign res_dwell_peak = dwell_peak_reg;
  assign res_dwell_phase = dwell_phase_reg;
  assign res_dwell_bin = dwell_bin_reg;

endmodule
