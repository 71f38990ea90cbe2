`include "mw_defs.vh"

module mw_timebase_target #(
    parameter DIST_W = 33,
    parameter QUARTER_W = 25
) (
    input wire clk,
    input wire rst_n,

    input wire                  step_now,
    input wire [`MW_STEP_W-1:0] shd_step,

    input wire                  disc_done,
    input wire [`MW_BIAS_W-1:0] disc_bias,
    input wire [`MW_RATE_W-1:0] disc_rate,
    input wire                  disc_holdover,

    input wire [`MW_PERIOD_MS_W-1:0] act_period_ms,
    input wire [       `MW_PS_W-1:0] act_cable_ps,
    input wire [       `MW_PS_W-1:0] act_user_ps,
    input wire [      QUARTER_W-1:0] quarter,
    input wire [               31:0] quarter_neg,

    input  wire                   form_start,
    input  wire [ `MW_TICK_W-1:0] boundary,
    input  wire [     DIST_W-1:0] distance,
    output wire                   forming,
    output wire                   drop_done,
    output wire                   m_target_valid,
    output wire [ `MW_TICK_W-1:0] m_target_tick,
    output wire [`MW_TFRAC_W-1:0] m_target_frac,
    output wire                   clamp_evt
);

  localparam OFS_W = 96;
  localparam FORM_W = 8;
  localparam RP_W = `MW_RATE_W + `MW_PERIOD_MS_W + 1;
  localparam PS_PROD_W = `MW_PS_W + 52;
  localparam CONV_W = PS_PROD_W - 16;

  localparam [31:0] AHEAD_MIN = 32'd130;
  localparam [50:0] PS_TO_TICK = 51'h5_5d0c_1f9e_0006;

  // formation schedule, clocks after the start
  localparam [FORM_W-1:0] F_MUL = 8'd1;
  localparam [FORM_W-1:0] F_OFFSET = 8'd2;
  localparam [FORM_W-1:0] F_COMPARE = 8'd3;
  localparam [FORM_W-1:0] F_CLAMP = 8'd4;
  localparam [FORM_W-1:0] F_TARGET = 8'd5;
  localparam [FORM_W-1:0] F_AHEAD = 8'd126;
  localparam [FORM_W-1:0] F_SEND = 8'd127;
  localparam [FORM_W-1:0] F_END = 8'd128;

  // kept loop outputs, corrected by each step; the correction is added in
  // the clock after the step from a local copy of D, which is early enough
  // because no target forms before the schedule settles again
  reg [`MW_BIAS_W-1:0] bias_reg;
  reg [`MW_RATE_W-1:0] rate_reg;
  reg                  hold_reg;
  reg                  bias_fix_reg;
  reg [`MW_STEP_W-1:0] bias_step_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      bias_reg      <= {`MW_BIAS_W{1'b0}};
      rate_reg      <= {`MW_RATE_W{1'b0}};
      hold_reg      <= 1'b0;
      bias_fix_reg  <= 1'b0;
      bias_step_reg <= {`MW_STEP_W{1'b0}};
    end else begin
      bias_fix_reg <= step_now;
      if (step_now) begin
        bias_step_reg <= shd_step;
      end
      if (disc_done) begin
        bias_reg <= disc_bias;
        rate_reg <= disc_rate;
        hold_reg <= disc_holdover;
      end else if (bias_fix_reg) begin
        bias_reg[63:32] <= bias_reg[63:32] + bias_step_reg;
      end
    end
  end

  // formation count and operands
  reg                       forming_reg;
  reg [         FORM_W-1:0] form_count_reg;
  reg [     `MW_BIAS_W-1:0] op_bias_reg;
  reg [     `MW_RATE_W-1:0] op_rate_reg;
  reg                       op_hold_reg;
  reg [`MW_PERIOD_MS_W-1:0] op_period_reg;
  reg [       `MW_PS_W-1:0] op_cable_reg;
  reg [       `MW_PS_W-1:0] op_user_reg;
  reg [      QUARTER_W-1:0] op_quarter_reg;
  reg [               31:0] op_quarter_neg_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      forming_reg        <= 1'b0;
      form_count_reg     <= {FORM_W{1'b0}};
      op_bias_reg        <= {`MW_BIAS_W{1'b0}};
      op_rate_reg        <= {`MW_RATE_W{1'b0}};
      op_hold_reg        <= 1'b0;
      op_period_reg      <= {`MW_PERIOD_MS_W{1'b0}};
      op_cable_reg       <= {`MW_PS_W{1'b0}};
      op_user_reg        <= {`MW_PS_W{1'b0}};
      op_quarter_reg     <= {QUARTER_W{1'b0}};
      op_quarter_neg_reg <= 32'd0;
    end else if (form_start) begin
      forming_reg        <= 1'b1;
      form_count_reg     <= 8'd1;
      op_bias_reg        <= bias_reg;
      op_rate_reg        <= rate_reg;
      op_hold_reg        <= hold_reg;
      op_period_reg      <= act_period_ms;
      op_cable_reg       <= act_cable_ps;
      op_user_reg        <= act_user_ps;
      op_quarter_reg     <= quarter;
      op_quarter_neg_reg <= quarter_neg;
    end else if (forming_reg) begin
      if (form_count_reg == F_END) begin
        forming_reg    <= 1'b0;
        form_count_reg <= {FORM_W{1'b0}};
      end else begin
        form_count_reg <= form_count_reg + 8'd1;
      end
    end
  end

  assign forming = forming_reg;

  // products: r P, and cable delay and user offset in ticks
  wire [RP_W-1:0] rp_product = $signed(op_rate_reg) * $signed({1'b0, op_period_reg});
  // the conversion floors away the low 16 bits of the products
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PS_PROD_W-1:0] cable_product = $signed(op_cable_reg) * $signed({1'b0, PS_TO_TICK});
  wire [PS_PROD_W-1:0] user_product = $signed(op_user_reg) * $signed({1'b0, PS_TO_TICK});
  /* verilator lint_on UNUSEDSIGNAL */

  reg [RP_W-1:0] rp_reg;
  reg [CONV_W-1:0] cable_reg;
  reg [CONV_W-1:0] user_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rp_reg    <= {RP_W{1'b0}};
      cable_reg <= {CONV_W{1'b0}};
      user_reg  <= {CONV_W{1'b0}};
    end else if (forming_reg && (form_count_reg == F_MUL)) begin
      rp_reg    <= op_hold_reg ? {RP_W{1'b0}} : rp_product;
      cable_reg <= cable_product[PS_PROD_W-1:16];
      user_reg  <= user_product[PS_PROD_W-1:16];
    end
  end

  // offset sum, clamp and target
  wire [      OFS_W-1:0] bias_w = {{16{op_bias_reg[63]}}, op_bias_reg, 16'd0};
  wire [      OFS_W-1:0] rp_w = {{(OFS_W - RP_W) {rp_reg[RP_W-1]}}, rp_reg};
  wire [      OFS_W-1:0] cable_w = {{(OFS_W - CONV_W) {cable_reg[CONV_W-1]}}, cable_reg};
  wire [      OFS_W-1:0] user_w = {{(OFS_W - CONV_W) {user_reg[CONV_W-1]}}, user_reg};
  wire [      OFS_W-1:0] quarter_w = {{(48 - QUARTER_W) {1'b0}}, op_quarter_reg, 48'd0};
  wire [      OFS_W-1:0] quarter_neg_w = {{16{op_quarter_neg_reg[31]}}, op_quarter_neg_reg, 48'd0};

  reg  [      OFS_W-1:0] offset_reg;
  reg                    above_reg;
  reg                    below_reg;
  reg                    clamped_reg;
  reg  [ `MW_TICK_W-1:0] target_tick_reg;
  reg  [`MW_TFRAC_W-1:0] target_frac_reg;
  reg  [     DIST_W-1:0] edge_ofs_reg;
  reg  [     DIST_W-1:0] ahead_reg;
  reg                    target_valid_reg;
  reg                    clamp_evt_reg;
  reg                    drop_reg;

  wire [      OFS_W-1:0] target_sum = {boundary, 48'd0} + offset_reg;
  wire                   ahead_ok = !ahead_reg[DIST_W-1] && (ahead_reg[DIST_W-2:0] >= AHEAD_MIN);

  always @(posedge clk) begin
    if (!rst_n) begin
      offset_reg       <= {OFS_W{1'b0}};
      above_reg        <= 1'b0;
      below_reg        <= 1'b0;
      clamped_reg      <= 1'b0;
      target_tick_reg  <= {`MW_TICK_W{1'b0}};
      target_frac_reg  <= {`MW_TFRAC_W{1'b0}};
      edge_ofs_reg     <= {DIST_W{1'b0}};
      ahead_reg        <= {DIST_W{1'b0}};
      target_valid_reg <= 1'b0;
      clamp_evt_reg    <= 1'b0;
      drop_reg         <= 1'b0;
    end else begin
      target_valid_reg <= 1'b0;
      clamp_evt_reg    <= 1'b0;
      if (forming_reg) begin
        case (form_count_reg)
          F_OFFSET: begin
            offset_reg <= bias_w + rp_w - cable_w + user_w;
          end
          F_COMPARE: begin
            above_reg <= $signed(offset_reg) > $signed(quarter_w);
            below_reg <= $signed(offset_reg) < $signed(quarter_neg_w);
          end
          F_CLAMP: begin
            clamped_reg <= above_reg || below_reg;
            if (above_reg) begin
              offset_reg <= quarter_w;
            end else if (below_reg) begin
              offset_reg <= quarter_neg_w;
            end
          end
          F_TARGET: begin
            target_tick_reg <= target_sum[OFS_W-1:48];
            target_frac_reg <= target_sum[47:0];
            edge_ofs_reg    <= offset_reg[DIST_W+47:48] + {{(DIST_W - 1) {1'b0}}, offset_reg[47]};
          end
          F_AHEAD: begin
            ahead_reg <= distance + edge_ofs_reg;
          end
          F_SEND: begin
            target_valid_reg <= ahead_ok;
            clamp_evt_reg    <= ahead_ok && clamped_reg;
            drop_reg         <= !ahead_ok;
          end
          F_END: begin
            drop_reg <= 1'b0;
          end
          default: begin
          end
        endcase
      end
    end
  end

  assign drop_done = drop_reg && (form_count_reg == F_END);
  assign m_target_valid = target_valid_reg;
  assign m_target_tick = target_tick_reg;
  assign m_target_frac = target_frac_reg;
  assign clamp_evt = clamp_evt_reg;

endmodule
