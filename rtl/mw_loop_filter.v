`include "mw_defs.vh"

module mw_loop_filter #(
    parameter STATE_W = 131
) (
    input wire clk,

    input wire [`MW_LSTEP_W-1:0] step,
    input wire                   start,
    input wire                   seed,
    input wire                   div_busy,
    input wire [`MW_LMODE_W-1:0] mode_start,
    input wire                   hand_off,
    input wire                   to_wide,

    input  wire [STATE_W-1:0] state_in,
    output wire [STATE_W-1:0] state_out,

    input wire [`MW_SHIFT_W-1:0] shift_k1,
    input wire [`MW_SHIFT_W-1:0] shift_k2,
    input wire [`MW_SHIFT_W-1:0] shift_k3,
    input wire [`MW_SHIFT_W-1:0] shift_f1,
    input wire [`MW_SHIFT_W-1:0] shift_f2,
    input wire [`MW_SHIFT_W-1:0] shift_d,

    input wire signed [             38:0] product,
    input wire        [             15:0] quot,
    input wire        [`MW_AID_REM_W-1:0] rem,

    output wire        [25:0] aid_num,
    output wire signed [23:0] cw,
    output wire signed [15:0] q,
    output wire signed [20:0] di
);

  localparam FILT_W = 48;
  localparam REM_W = `MW_AID_REM_W;
  localparam FRAC_W = 24;
  localparam FIELDS_W = 2 * FILT_W + REM_W + FRAC_W;
  localparam SUM_W = 56;
  localparam LIMB_W = 28;
  localparam PROD_W = 39;
  localparam CW_W = 24;
  localparam AID_W = 26;
  localparam DI_W = 21;
  localparam Q_W = 16;
  localparam [AID_W-1:0] AID_OFFSET = 26'd25231360;
  localparam [Q_W-1:0] AID_BIAS = 16'd16384;

  generate
    if (STATE_W != FIELDS_W) begin : g_state_width
      // a state width that does not match the fields stops elaboration on purpose
      mw_loop_filter_state_width_mismatch u_mismatch ();
    end
  endgenerate

  // stored state as read
  wire [FILT_W-1:0] in_a;
  wire [FILT_W-1:0] in_f;
  wire [ REM_W-1:0] in_rem;
  wire [FRAC_W-1:0] in_dfrac;

  assign {in_a, in_f, in_rem, in_dfrac} = state_in;

  // integrators and remainders
  reg signed [FILT_W-1:0] a_reg;
  reg signed [FILT_W-1:0] f_reg;
  reg [REM_W-1:0] rem_reg;
  reg [FRAC_W-1:0] dfrac_reg;

  // gain products and the sum
  reg signed [FILT_W-1:0] p_k1_reg;
  reg signed [FILT_W-1:0] p_k2_reg;
  reg signed [FILT_W-1:0] p_k3_reg;
  reg signed [FILT_W-1:0] p_f1_reg;
  reg signed [FILT_W-1:0] p_f2_reg;
  reg signed [SUM_W-1:0] sum_reg;
  reg carry_reg;

  // filter outputs
  reg signed [CW_W-1:0] cw_reg;
  reg signed [AID_W-1:0] aid_sum_reg;
  reg [AID_W-1:0] aid_num_reg;
  reg signed [DI_W-1:0] di_reg;
  reg signed [Q_W-1:0] q_reg;

  // loop terms by mode: the PLL waits for the narrow FLL, and the FLL runs at half gain once narrow
  wire pll_off = mode_start == `MW_LMODE_WIDE;
  wire fll_off = (mode_start == `MW_LMODE_TRIAL) || (mode_start == `MW_LMODE_LOCKED);
  wire fll_narrow = mode_start == `MW_LMODE_NARROW;

  // the trial runs a second-order PLL of twice the natural frequency, so the rate term waits for lock
  wire trial = mode_start == `MW_LMODE_TRIAL;
  wire rate_off = pll_off || trial;

  // gain and addend of the step
  reg [`MW_SHIFT_W:0] gain_shift;
  reg [1:0] gain_boost;
  reg signed [SUM_W-1:0] addend;
  always @(*) begin
    gain_shift = {1'b0, shift_k3};
    gain_boost = 2'd0;
    addend = {{(SUM_W - FILT_W) {p_k3_reg[FILT_W-1]}}, p_k3_reg};
    case (step)
      `MW_LSTEP_TAKE_K2: begin
        gain_shift = {1'b0, shift_k2};
        gain_boost = {trial, 1'b0};
      end
      `MW_LSTEP_TAKE_K1: begin
        gain_shift = {1'b0, shift_k1};
        gain_boost = {1'b0, trial};
      end
      `MW_LSTEP_TAKE_F1: gain_shift = {1'b0, shift_f1} + {{`MW_SHIFT_W{1'b0}}, fll_narrow};
      `MW_LSTEP_TAKE_F2: gain_shift = {1'b0, shift_f2} + {{`MW_SHIFT_W{1'b0}}, fll_narrow};
      `MW_LSTEP_A_F2_LO, `MW_LSTEP_A_F2_HI:
      addend = {{(SUM_W - FILT_W) {p_f2_reg[FILT_W-1]}}, p_f2_reg};
      `MW_LSTEP_F_K2_LO, `MW_LSTEP_F_K2_HI:
      addend = {{(SUM_W - FILT_W) {p_k2_reg[FILT_W-1]}}, p_k2_reg};
      `MW_LSTEP_F_F1_LO, `MW_LSTEP_F_F1_HI:
      addend = {{(SUM_W - FILT_W) {p_f1_reg[FILT_W-1]}}, p_f1_reg};
      `MW_LSTEP_F_A_LO, `MW_LSTEP_F_A_HI: addend = {{(SUM_W - FILT_W) {a_reg[FILT_W-1]}}, a_reg};
      `MW_LSTEP_V_K1_LO, `MW_LSTEP_V_K1_HI:
      addend = {{(SUM_W - FILT_W) {p_k1_reg[FILT_W-1]}}, p_k1_reg};
      `MW_LSTEP_TAKE_DLL: gain_shift = {1'b0, shift_d};
      `MW_LSTEP_DLL_LO, `MW_LSTEP_DLL_HI: addend = {{(SUM_W - FRAC_W) {1'b0}}, dfrac_reg};
      default: ;
    endcase
  end

  // gain product, floor(e * M * 2^(8+b) / 2^S)
  // the boosted PLL products fit, because the phase error times the mantissa is below 2^36
  wire signed [FILT_W-1:0] gain_base = $signed(
      {{(FILT_W - PROD_W - 8) {product[PROD_W-1]}}, product, 8'd0}
  ) <<< gain_boost;
  wire signed [FILT_W-1:0] gain_scaled = gain_base >>> gain_shift;

  // accumulator in two limbs
  wire [LIMB_W:0] limb_lo = {1'b0, sum_reg[LIMB_W-1:0]} + {1'b0, addend[LIMB_W-1:0]};
  wire [LIMB_W-1:0] limb_hi = sum_reg[SUM_W-1:LIMB_W] + addend[SUM_W-1:LIMB_W]
      + {{(LIMB_W - 1) {1'b0}}, carry_reg};
  wire sum_fits = (&sum_reg[SUM_W-1:FILT_W-1]) | ~(|sum_reg[SUM_W-1:FILT_W-1]);
  wire signed [FILT_W-1:0] sum_sat = sum_fits ? sum_reg[FILT_W-1:0]
      : {sum_reg[SUM_W-1], {(FILT_W - 1) {~sum_reg[SUM_W-1]}}};

  always @(posedge clk) begin
    case (step)
      `MW_LSTEP_IDLE: begin
        if (start) begin
          a_reg <= seed ? {FILT_W{1'b0}} : in_a;
          f_reg <= seed ? {FILT_W{1'b0}} : in_f;
          rem_reg <= seed ? {REM_W{1'b0}} : in_rem;
          dfrac_reg <= seed ? {FRAC_W{1'b0}} : in_dfrac;
        end
      end

      // PLL products
      `MW_LSTEP_GAIN_K1: p_k3_reg <= rate_off ? {FILT_W{1'b0}} : gain_scaled;
      `MW_LSTEP_TAKE_K2: p_k2_reg <= pll_off ? {FILT_W{1'b0}} : gain_scaled;
      `MW_LSTEP_TAKE_K1: p_k1_reg <= pll_off ? {FILT_W{1'b0}} : gain_scaled;

      // FLL products
      `MW_LSTEP_TAKE_F1: p_f1_reg <= fll_off ? {FILT_W{1'b0}} : gain_scaled;
      `MW_LSTEP_TAKE_F2: begin
        p_f2_reg <= fll_off ? {FILT_W{1'b0}} : gain_scaled;
        sum_reg  <= {{(SUM_W - FILT_W) {a_reg[FILT_W-1]}}, a_reg};
      end

      // carrier filter
      `MW_LSTEP_A_K3_LO, `MW_LSTEP_A_F2_LO, `MW_LSTEP_F_K2_LO, `MW_LSTEP_F_F1_LO,
          `MW_LSTEP_F_A_LO, `MW_LSTEP_V_K1_LO, `MW_LSTEP_DLL_LO: begin
        sum_reg[LIMB_W-1:0] <= limb_lo[LIMB_W-1:0];
        carry_reg <= limb_lo[LIMB_W];
      end
      `MW_LSTEP_A_K3_HI, `MW_LSTEP_A_F2_HI, `MW_LSTEP_F_K2_HI, `MW_LSTEP_F_F1_HI,
          `MW_LSTEP_F_A_HI, `MW_LSTEP_V_K1_HI, `MW_LSTEP_DLL_HI: begin
        sum_reg[SUM_W-1:LIMB_W] <= limb_hi;
      end
      // restart the rate integrator at the hand-off and at every return to the wide mode
      // it holds the pull-in transient at the hand-off, and the wide FLL never changes it with
      // FLL_K2 at 0, so a kept rate would move f at every dump
      `MW_LSTEP_A_SAT: begin
        a_reg   <= (hand_off || to_wide) ? {FILT_W{1'b0}} : sum_sat;
        sum_reg <= {{(SUM_W - FILT_W) {f_reg[FILT_W-1]}}, f_reg};
      end
      `MW_LSTEP_F_SAT: begin
        f_reg   <= sum_sat;
        sum_reg <= {{(SUM_W - FILT_W) {sum_sat[FILT_W-1]}}, sum_sat};
      end
      `MW_LSTEP_V_SAT: cw_reg <= sum_sat[FILT_W-1:FILT_W-CW_W];

      // carrier aiding
      `MW_LSTEP_AID_SUM:
      aid_sum_reg <= {{(AID_W - CW_W) {cw_reg[CW_W-1]}}, cw_reg} + {{(AID_W - REM_W) {1'b0}}, rem_reg};
      `MW_LSTEP_AID_NUM: aid_num_reg <= aid_sum_reg + AID_OFFSET;
      `MW_LSTEP_WAIT_AID: begin
        if (!div_busy) begin
          q_reg   <= quot - AID_BIAS;
          rem_reg <= rem;
        end
      end

      // code filter
      `MW_LSTEP_TAKE_DLL: sum_reg <= {{(SUM_W - FILT_W) {gain_scaled[FILT_W-1]}}, gain_scaled};
      `MW_LSTEP_DLL_SPLIT: begin
        di_reg <= sum_reg[FRAC_W+DI_W-1:FRAC_W];
        dfrac_reg <= sum_reg[FRAC_W-1:0];
      end
      default: ;
    endcase
  end

  assign state_out = {a_reg, f_reg, rem_reg, dfrac_reg};
  assign aid_num = aid_num_reg;
  assign cw = cw_reg;
  assign q = q_reg;
  assign di = di_reg;

endmodule
