`include "mw_defs.vh"

module mw_loop_seq #(
    parameter STATE_W   = 663,
    parameter GAIN_USED = 21
) (
    input wire clk,
    input wire rst_n,

    input wire                        start,
    input wire                        seed,
    input wire signed [`MW_ACC_W-1:0] dump_ie,
    input wire signed [`MW_ACC_W-1:0] dump_qe,
    input wire signed [`MW_ACC_W-1:0] dump_ip,
    input wire signed [`MW_ACC_W-1:0] dump_qp,
    input wire signed [`MW_ACC_W-1:0] dump_il,
    input wire signed [`MW_ACC_W-1:0] dump_ql,
    input wire        [`MW_NCO_W-1:0] init_carr,
    input wire        [`MW_NCO_W-1:0] init_code,
    input wire        [  STATE_W-1:0] state_in,
    input wire        [GAIN_USED-1:0] cfg_pll_k1,
    input wire        [GAIN_USED-1:0] cfg_pll_k2,
    input wire        [GAIN_USED-1:0] cfg_pll_k3,
    input wire        [GAIN_USED-1:0] cfg_fll_k1,
    input wire        [GAIN_USED-1:0] cfg_fll_k2,
    input wire        [GAIN_USED-1:0] cfg_dll_k,
    input wire        [         27:0] cfg_lock,
    input wire        [          2:0] cfg_cn0_win,
    input wire        [          7:0] cfg_bitsync_n,

    output wire                        done,
    output wire        [  STATE_W-1:0] state_out,
    output wire        [`MW_NCO_W-1:0] upd_carr,
    output wire        [`MW_NCO_W-1:0] upd_code,
    output wire                        locked,
    output wire                        bitsync,
    output wire        [`MW_CN0_W-1:0] cn0,
    output wire                        lock_lost,
    output wire                        nav_push,
    output wire signed [         22:0] nav_i,
    output wire signed [         22:0] nav_q
);

  // state field widths
  localparam FILT_W = 48;
  localparam REM_W = `MW_AID_REM_W;
  localparam FRAC_W = 24;
  localparam ACC_W = `MW_ACC_W;
  localparam LOCKF_W = 26;
  localparam COUNT_W = 8;
  localparam MS_W = 5;
  localparam BINS = 20;
  localparam HIST_W = BINS * COUNT_W;
  localparam NAV_W = 23;
  localparam BLK_W = 17;
  localparam WIDE_W = 27;
  localparam NB_W = 31;
  localparam WB_W = 27;
  localparam CN0_W = `MW_CN0_W;
  localparam FIELDS_W = 2 * `MW_NCO_W + 2 * FILT_W + REM_W + FRAC_W + 2 * ACC_W + 1 + 2 * LOCKF_W
      + COUNT_W + 1 + MS_W + HIST_W + COUNT_W + MS_W + 1 + 2 * NAV_W + 1 + 2 * BLK_W + WIDE_W + 1
      + COUNT_W + NB_W + WB_W + CN0_W;

  // datapath widths
  localparam SUM_W = 56;
  localparam LIMB_W = 28;
  localparam ANGLE_W = 21;
  localparam MAG_W = 24;
  localparam CORDIC_IN_W = 22;
  localparam MUL_A_W = 21;
  localparam MUL_B_W = 18;
  localparam PROD_W = MUL_A_W + MUL_B_W;
  localparam XPROD_W = 38;
  localparam XLO_W = 19;
  localparam CW_W = 24;
  localparam AID_W = 26;
  localparam D_W = 18;
  localparam DI_W = 21;
  localparam Q_W = 16;
  localparam CN0_SHIFT = 7;
  localparam CN0_IN_W = `MW_ACC_W - CN0_SHIFT;
  localparam DIV_NUM_W = 48;
  localparam DIV_DEN_W = 32;
  localparam [MS_W-1:0] LAST_MS = 5'd19;
  localparam [AID_W-1:0] AID_OFFSET = 26'd25231360;
  localparam [Q_W-1:0] AID_BIAS = 16'd16384;

  // steps of one dump
  localparam [6:0] S_IDLE = 7'd0;
  localparam [6:0] S_CORDIC_E = 7'd1;
  localparam [6:0] S_WAIT_E = 7'd2;
  localparam [6:0] S_WAIT_L = 7'd3;
  localparam [6:0] S_ENVELOPE = 7'd4;
  localparam [6:0] S_ABS = 7'd5;
  localparam [6:0] S_DIV_DLL = 7'd6;
  localparam [6:0] S_TAKE_B = 7'd7;
  localparam [6:0] S_TAKE_C = 7'd8;
  localparam [6:0] S_TAKE_D = 7'd9;
  localparam [6:0] S_CROSS_LO = 7'd10;
  localparam [6:0] S_CROSS_HI = 7'd11;
  localparam [6:0] S_NORM = 7'd12;
  localparam [6:0] S_WAIT_P = 7'd13;
  localparam [6:0] S_GAIN_K2 = 7'd14;
  localparam [6:0] S_GAIN_K1 = 7'd15;
  localparam [6:0] S_TAKE_K2 = 7'd16;
  localparam [6:0] S_TAKE_K1 = 7'd17;
  localparam [6:0] S_LOCK_FILT = 7'd18;
  localparam [6:0] S_LOCK_MUL = 7'd19;
  localparam [6:0] S_CN0_IN = 7'd20;
  localparam [6:0] S_LOCK_PASS = 7'd21;
  localparam [6:0] S_LOCK_COUNT = 7'd22;
  localparam [6:0] S_CN0_QQ = 7'd23;
  localparam [6:0] S_WAIT_F = 7'd24;
  localparam [6:0] S_GAIN_F2 = 7'd25;
  localparam [6:0] S_TAKE_F1 = 7'd26;
  localparam [6:0] S_TAKE_F2 = 7'd27;
  localparam [6:0] S_A_K3_LO = 7'd28;
  localparam [6:0] S_A_K3_HI = 7'd29;
  localparam [6:0] S_A_F2_LO = 7'd30;
  localparam [6:0] S_A_F2_HI = 7'd31;
  localparam [6:0] S_A_SAT = 7'd32;
  localparam [6:0] S_F_K2_LO = 7'd33;
  localparam [6:0] S_F_K2_HI = 7'd34;
  localparam [6:0] S_F_F1_LO = 7'd35;
  localparam [6:0] S_F_F1_HI = 7'd36;
  localparam [6:0] S_F_A_LO = 7'd37;
  localparam [6:0] S_F_A_HI = 7'd38;
  localparam [6:0] S_F_SAT = 7'd39;
  localparam [6:0] S_V_K1_LO = 7'd40;
  localparam [6:0] S_V_K1_HI = 7'd41;
  localparam [6:0] S_V_SAT = 7'd42;
  localparam [6:0] S_AID_SUM = 7'd43;
  localparam [6:0] S_AID_NUM = 7'd44;
  localparam [6:0] S_WAIT_DLL = 7'd45;
  localparam [6:0] S_GAIN_D = 7'd46;
  localparam [6:0] S_GAIN_D_WAIT = 7'd47;
  localparam [6:0] S_TAKE_DLL = 7'd48;
  localparam [6:0] S_DLL_LO = 7'd49;
  localparam [6:0] S_DLL_HI = 7'd50;
  localparam [6:0] S_DLL_SPLIT = 7'd51;
  localparam [6:0] S_BITSYNC = 7'd52;
  localparam [6:0] S_BLOCK_SI = 7'd53;
  localparam [6:0] S_BLOCK_SQ = 7'd54;
  localparam [6:0] S_BLOCK_TAKE = 7'd55;
  localparam [6:0] S_BLOCK_SUM = 7'd56;
  localparam [6:0] S_BLOCK_END = 7'd57;
  localparam [6:0] S_EST_NUM = 7'd58;
  localparam [6:0] S_EST_DEN = 7'd59;
  localparam [6:0] S_WAIT_AID = 7'd60;
  localparam [6:0] S_WORD_SUM = 7'd61;
  localparam [6:0] S_WORD_CODE = 7'd62;
  localparam [6:0] S_WAIT_CN0 = 7'd63;
  localparam [6:0] S_CN0_TABLE = 7'd64;
  localparam [6:0] S_FINISH = 7'd65;

  generate
    if (STATE_W != FIELDS_W) begin : g_state_width
      // a state width that does not match the fields stops elaboration on purpose
      mw_loop_seq_state_width_mismatch u_mismatch ();
    end
  endgenerate

  // gain and configuration fields
  wire [15:0] mant_k1 = cfg_pll_k1[15:0];
  wire [15:0] mant_k2 = cfg_pll_k2[15:0];
  wire [15:0] mant_k3 = cfg_pll_k3[15:0];
  wire [15:0] mant_f1 = cfg_fll_k1[15:0];
  wire [15:0] mant_f2 = cfg_fll_k2[15:0];
  wire [15:0] mant_d = cfg_dll_k[15:0];
  wire [`MW_SHIFT_W-1:0] shift_k1 = cfg_pll_k1[20:16];
  wire [`MW_SHIFT_W-1:0] shift_k2 = cfg_pll_k2[20:16];
  wire [`MW_SHIFT_W-1:0] shift_k3 = cfg_pll_k3[20:16];
  wire [`MW_SHIFT_W-1:0] shift_f1 = cfg_fll_k1[20:16];
  wire [`MW_SHIFT_W-1:0] shift_f2 = cfg_fll_k2[20:16];
  wire [`MW_SHIFT_W-1:0] shift_d = cfg_dll_k[20:16];
  wire [3:0] lock_alpha = cfg_lock[3:0];
  wire [7:0] lock_ratio = cfg_lock[11:4];
  wire [7:0] lock_n_lock = cfg_lock[19:12];
  wire [7:0] lock_n_loss = cfg_lock[27:20];
  wire [2:0] cn0_win = cfg_cn0_win;
  wire [7:0] bitsync_n = cfg_bitsync_n;

  // stored state as read
  wire [`MW_NCO_W-1:0] in_init_carr;
  wire [`MW_NCO_W-1:0] in_init_code;
  wire [FILT_W-1:0] in_a;
  wire [FILT_W-1:0] in_f;
  wire [REM_W-1:0] in_rem;
  wire [FRAC_W-1:0] in_dfrac;
  wire [ACC_W-1:0] in_ip_prev;
  wire [ACC_W-1:0] in_qp_prev;
  wire in_prev_valid;
  wire [LOCKF_W-1:0] in_li;
  wire [LOCKF_W-1:0] in_lq;
  wire [COUNT_W-1:0] in_lcount;
  wire in_locked;
  wire [MS_W-1:0] in_ms;
  wire [HIST_W-1:0] in_hist;
  wire [COUNT_W-1:0] in_hmax;
  wire [MS_W-1:0] in_hbin;
  wire in_bitsync;
  wire [NAV_W-1:0] in_nav_i;
  wire [NAV_W-1:0] in_nav_q;
  wire in_nav_on;
  wire [BLK_W-1:0] in_si;
  wire [BLK_W-1:0] in_sq;
  wire [WIDE_W-1:0] in_w;
  wire in_blk_ok;
  wire [COUNT_W-1:0] in_nblk;
  wire [NB_W-1:0] in_nb;
  wire [WB_W-1:0] in_wb;
  wire [CN0_W-1:0] in_cn0;

  assign {in_init_carr, in_init_code, in_a, in_f, in_rem, in_dfrac, in_ip_prev, in_qp_prev,
          in_prev_valid, in_li, in_lq, in_lcount, in_locked, in_ms, in_hist, in_hmax, in_hbin,
          in_bitsync, in_nav_i, in_nav_q, in_nav_on, in_si, in_sq, in_w, in_blk_ok, in_nblk,
          in_nb, in_wb, in_cn0} = state_in;

  // working state
  reg [`MW_NCO_W-1:0] init_carr_reg;
  reg [`MW_NCO_W-1:0] init_code_reg;
  reg signed [FILT_W-1:0] a_reg;
  reg signed [FILT_W-1:0] f_reg;
  reg [REM_W-1:0] rem_reg;
  reg [FRAC_W-1:0] dfrac_reg;
  reg signed [ACC_W-1:0] ip_prev_reg;
  reg signed [ACC_W-1:0] qp_prev_reg;
  reg prev_valid_reg;
  reg [LOCKF_W-1:0] li_reg;
  reg [LOCKF_W-1:0] lq_reg;
  reg [COUNT_W-1:0] lcount_reg;
  reg locked_reg;
  reg [MS_W-1:0] ms_reg;
  reg [HIST_W-1:0] hist_reg;
  reg [COUNT_W-1:0] hmax_reg;
  reg [MS_W-1:0] hbin_reg;
  reg bitsync_reg;
  reg signed [NAV_W-1:0] nav_i_reg;
  reg signed [NAV_W-1:0] nav_q_reg;
  reg nav_on_reg;
  reg signed [BLK_W-1:0] si_reg;
  reg signed [BLK_W-1:0] sq_reg;
  reg [WIDE_W-1:0] w_reg;
  reg blk_ok_reg;
  reg [COUNT_W-1:0] nblk_reg;
  reg [NB_W-1:0] nb_reg;
  reg [WB_W-1:0] wb_reg;
  reg [CN0_W-1:0] cn0_reg;

  // control of this dump
  reg [6:0] step_reg;
  reg done_reg;
  reg locked_start_reg;
  reg bitsync_start_reg;
  reg lock_lost_reg;
  reg declared_reg;
  reg nav_push_reg;
  reg block_end_reg;
  reg estimate_reg;
  reg block_used_reg;
  reg pass_reg;

  // datapath registers
  reg [MAG_W-1:0] early_reg;
  reg [MAG_W-1:0] late_reg;
  reg [MAG_W:0] el_sum_reg;
  reg signed [MAG_W:0] el_diff_reg;
  reg [MAG_W:0] el_abs_reg;
  reg el_neg_reg;
  reg signed [XPROD_W-1:0] prod_a_reg;
  reg signed [XPROD_W-1:0] prod_b_reg;
  reg signed [XPROD_W-1:0] prod_c_reg;
  reg signed [XPROD_W-1:0] prod_d_reg;
  reg signed [XPROD_W-1:0] cross_reg;
  reg signed [XPROD_W-1:0] dot_reg;
  reg cross_borrow_reg;
  reg dot_carry_reg;
  reg signed [CORDIC_IN_W-1:0] cross_norm_reg;
  reg signed [CORDIC_IN_W-1:0] dot_norm_reg;
  reg signed [ANGLE_W-1:0] ep_reg;
  reg signed [ANGLE_W-1:0] ef_reg;
  reg signed [FILT_W-1:0] p_k1_reg;
  reg signed [FILT_W-1:0] p_k2_reg;
  reg signed [FILT_W-1:0] p_k3_reg;
  reg signed [FILT_W-1:0] p_f1_reg;
  reg signed [FILT_W-1:0] p_f2_reg;
  reg signed [SUM_W-1:0] sum_reg;
  reg carry_reg;
  reg signed [CW_W-1:0] cw_reg;
  reg signed [AID_W-1:0] aid_sum_reg;
  reg [AID_W-1:0] aid_num_reg;
  reg signed [D_W-1:0] d_reg;
  reg signed [DI_W-1:0] di_reg;
  reg signed [Q_W-1:0] q_reg;
  reg [ACC_W-1:0] abs_i_reg;
  reg [ACC_W-1:0] abs_q_reg;
  reg signed [LOCKF_W:0] li_delta_reg;
  reg signed [LOCKF_W:0] lq_delta_reg;
  reg [LOCKF_W-1:0] li_step_reg;
  reg [LOCKF_W-1:0] lq_step_reg;
  reg [NB_W-1:0] square_shift_reg;
  reg [WB_W-1:0] w_shift_reg;
  reg signed [CN0_IN_W-1:0] cn0_q_reg;
  reg [31:0] square_reg;
  reg signed [31:0] est_num_reg;
  reg signed [33:0] est_den_reg;
  reg [31:0] wb20_reg;
  reg [5:0] cn0_pos_reg;
  reg [4:0] cn0_mant_reg;
  reg cn0_zero_reg;
  reg [`MW_NCO_W-1:0] carr_word_reg;
  reg [`MW_NCO_W-1:0] code_word_reg;

  // shared units
  reg cordic_start;
  reg signed [CORDIC_IN_W-1:0] cordic_x;
  reg signed [CORDIC_IN_W-1:0] cordic_y;
  wire cordic_busy;
  wire signed [ANGLE_W-1:0] cordic_angle;
  wire [MAG_W-1:0] cordic_magnitude;

  mw_loop_cordic u_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (cordic_start),
      .x_in     (cordic_x),
      .y_in     (cordic_y),
      .busy     (cordic_busy),
      .angle    (cordic_angle),
      .magnitude(cordic_magnitude)
  );

  reg signed  [MUL_A_W-1:0] mul_a;
  reg signed  [MUL_B_W-1:0] mul_b;
  wire signed [ PROD_W-1:0] mul_product;

  mw_loop_mul #(
      .A_W(MUL_A_W),
      .B_W(MUL_B_W)
  ) u_mul (
      .clk    (clk),
      .a      (mul_a),
      .b      (mul_b),
      .product(mul_product)
  );

  reg div_start;
  reg [DIV_NUM_W-1:0] div_numer;
  reg [DIV_DEN_W-1:0] div_denom;
  wire div_busy;
  wire div_done;
  wire [DIV_NUM_W-1:0] div_quot;
  wire [DIV_DEN_W-1:0] div_rem;
  wire unused_div = &{1'b0, div_done, div_rem[DIV_DEN_W-1:REM_W], div_quot[DIV_NUM_W-1]};

  mw_div_iter #(
      .NUM_W(DIV_NUM_W),
      .DEN_W(DIV_DEN_W)
  ) u_div (
      .clk  (clk),
      .rst_n(rst_n),
      .start(div_start),
      .numer(div_numer),
      .denom(div_denom),
      .busy (div_busy),
      .done (div_done),
      .quot (div_quot),
      .rem  (div_rem)
  );

  wire signed [11:0] table_exponent;
  wire [4:0] table_mantissa;

  mw_cn0_table u_table (
      .position      (cn0_pos_reg),
      .mantissa      (cn0_mant_reg),
      .exponent_value(table_exponent),
      .mantissa_value(table_mantissa)
  );

  // gain product, floor(e * M * 2^8 / 2^S)
  reg [`MW_SHIFT_W-1:0] gain_shift;
  wire signed [FILT_W-1:0] gain_scaled = $signed(
      {{(FILT_W - PROD_W - 8) {mul_product[PROD_W-1]}}, mul_product, 8'd0}
  ) >>> gain_shift;

  // accumulator in two limbs
  reg signed [SUM_W-1:0] addend;
  wire [LIMB_W:0] limb_lo = {1'b0, sum_reg[LIMB_W-1:0]} + {1'b0, addend[LIMB_W-1:0]};
  wire [LIMB_W-1:0] limb_hi = sum_reg[SUM_W-1:LIMB_W] + addend[SUM_W-1:LIMB_W]
      + {{(LIMB_W - 1) {1'b0}}, carry_reg};
  wire sum_fits = (&sum_reg[SUM_W-1:FILT_W-1]) | ~(|sum_reg[SUM_W-1:FILT_W-1]);
  wire signed [FILT_W-1:0] sum_sat = sum_fits ? sum_reg[FILT_W-1:0]
      : {sum_reg[SUM_W-1], {(FILT_W - 1) {~sum_reg[SUM_W-1]}}};

  // cross and dot, low limb
  wire [XLO_W:0] cross_lo = {1'b0, prod_a_reg[XLO_W-1:0]} - {1'b0, prod_b_reg[XLO_W-1:0]};
  wire [XLO_W:0] dot_lo = {1'b0, prod_c_reg[XLO_W-1:0]} + {1'b0, prod_d_reg[XLO_W-1:0]};

  // smallest shift that brings cross and dot into the CORDIC input
  reg [3:0] norm_shift;
  integer shift_index;
  always @(*) begin
    norm_shift = 4'd15;
    for (shift_index = 15; shift_index >= 0; shift_index = shift_index - 1) begin
      if (fits_cordic(cross_reg, shift_index) && fits_cordic(dot_reg, shift_index)) begin
        norm_shift = shift_index[3:0];
      end
    end
  end
  wire signed [XPROD_W-1:0] cross_shifted = cross_reg >>> norm_shift;
  wire signed [XPROD_W-1:0] dot_shifted = dot_reg >>> norm_shift;
  wire unused_shifted = &{1'b0, cross_shifted[XPROD_W-1:CORDIC_IN_W],
                          dot_shifted[XPROD_W-1:CORDIC_IN_W]};

  // lock detector
  wire signed [LOCKF_W:0] li_step = li_delta_reg >>> lock_alpha;
  wire signed [LOCKF_W:0] lq_step = lq_delta_reg >>> lock_alpha;
  wire [COUNT_W:0] lcount_inc = {1'b0, lcount_reg} + 1'b1;
  wire [25:0] li_scaled = {4'd0, li_reg[LOCKF_W-1:8], 4'd0};

  // bit-edge histogram
  wire sign_change = dump_ip[ACC_W-1] ^ ip_prev_reg[ACC_W-1];
  wire hist_update = locked_start_reg && prev_valid_reg && !bitsync_start_reg && sign_change;
  reg [COUNT_W-1:0] hist_count;
  integer bin;
  always @(*) begin
    hist_count = {COUNT_W{1'b0}};
    for (bin = 0; bin < BINS; bin = bin + 1) begin
      if (ms_reg == bin[MS_W-1:0]) hist_count = hist_reg[bin*COUNT_W+:COUNT_W];
    end
  end
  wire [COUNT_W-1:0] hist_next = hist_count + 1'b1;
  reg  [ HIST_W-1:0] hist_written;
  always @(*) begin
    hist_written = hist_reg;
    for (bin = 0; bin < BINS; bin = bin + 1) begin
      if (ms_reg == bin[MS_W-1:0]) hist_written[bin*COUNT_W+:COUNT_W] = hist_next;
    end
  end
  wire [COUNT_W-1:0] hmax_next = (hist_next > hmax_reg) ? hist_next : hmax_reg;
  wire [MS_W-1:0] bit_last = (hbin_reg == {MS_W{1'b0}}) ? LAST_MS : hbin_reg - 1'b1;
  wire [MS_W-1:0] block_last = bitsync_start_reg ? bit_last : LAST_MS;
  wire signed [CN0_IN_W-1:0] cn0_i = dump_ip[ACC_W-1:CN0_SHIFT];
  wire signed [CN0_IN_W-1:0] cn0_q = dump_qp[ACC_W-1:CN0_SHIFT];

  // C/N0 quotient to table index
  reg [5:0] lead_pos;
  integer lead_index;
  always @(*) begin
    lead_pos = 6'd0;
    for (lead_index = 0; lead_index < 47; lead_index = lead_index + 1) begin
      if (div_quot[lead_index]) lead_pos = lead_index[5:0];
    end
  end
  wire [46:0] lead_aligned = div_quot[46:0] << (6'd46 - lead_pos);
  wire signed [12:0] cn0_sum = table_exponent + $signed({8'd0, table_mantissa});
  wire [31:0] square_shifted = square_reg >> cn0_win;
  wire unused_cn0 = &{
    1'b0, lead_aligned[46], lead_aligned[40:0], square_shifted[31:NB_W], li_step[LOCKF_W], lq_step[LOCKF_W]
  };
  wire est_num_pos = !est_num_reg[31] && (est_num_reg != 32'sd0);
  wire est_den_pos = !est_den_reg[33] && (est_den_reg != 34'sd0);

  // operand selection
  always @(*) begin
    cordic_start = 1'b0;
    cordic_x = {dump_ie, 4'd0};
    cordic_y = {dump_qe, 4'd0};
    mul_a = ep_reg;
    mul_b = {2'b00, mant_k3};
    gain_shift = shift_k3;
    addend = {{(SUM_W - FILT_W) {p_k3_reg[FILT_W-1]}}, p_k3_reg};
    div_start = 1'b0;
    div_numer = {{(DIV_NUM_W - MAG_W - 17) {1'b0}}, el_abs_reg, 16'd0};
    div_denom = {{(DIV_DEN_W - MAG_W - 1) {1'b0}}, el_sum_reg};
    case (step_reg)
      S_CORDIC_E: cordic_start = 1'b1;
      S_WAIT_E: begin
        cordic_start = !cordic_busy;
        cordic_x = {dump_il, 4'd0};
        cordic_y = {dump_ql, 4'd0};
      end
      S_WAIT_L: begin
        cordic_start = !cordic_busy;
        cordic_x = {dump_ip, 4'd0};
        cordic_y = {dump_qp, 4'd0};
      end
      S_ENVELOPE: begin
        mul_a = {{(MUL_A_W - ACC_W) {ip_prev_reg[ACC_W-1]}}, ip_prev_reg};
        mul_b = dump_qp;
      end
      S_ABS: begin
        mul_a = {{(MUL_A_W - ACC_W) {qp_prev_reg[ACC_W-1]}}, qp_prev_reg};
        mul_b = dump_ip;
      end
      S_DIV_DLL: begin
        div_start = 1'b1;
        mul_a = {{(MUL_A_W - ACC_W) {ip_prev_reg[ACC_W-1]}}, ip_prev_reg};
        mul_b = dump_ip;
      end
      S_TAKE_B: begin
        mul_a = {{(MUL_A_W - ACC_W) {qp_prev_reg[ACC_W-1]}}, qp_prev_reg};
        mul_b = dump_qp;
      end
      S_WAIT_P: begin
        cordic_start = !cordic_busy;
        cordic_x = dot_norm_reg;
        cordic_y = cross_norm_reg;
        mul_a = cordic_angle;
      end
      S_GAIN_K2: mul_b = {2'b00, mant_k2};
      S_GAIN_K1: mul_b = {2'b00, mant_k1};
      S_TAKE_K2: gain_shift = shift_k2;
      S_TAKE_K1: gain_shift = shift_k1;
      S_LOCK_MUL: begin
        mul_a = {3'd0, lq_reg[LOCKF_W-1:8]};
        mul_b = {10'd0, lock_ratio};
      end
      S_CN0_IN: begin
        mul_a = {{(MUL_A_W - CN0_IN_W) {cn0_i[CN0_IN_W-1]}}, cn0_i};
        mul_b = {{(MUL_B_W - CN0_IN_W) {cn0_i[CN0_IN_W-1]}}, cn0_i};
      end
      S_LOCK_PASS: begin
        mul_a = {{(MUL_A_W - CN0_IN_W) {cn0_q_reg[CN0_IN_W-1]}}, cn0_q_reg};
        mul_b = {{(MUL_B_W - CN0_IN_W) {cn0_q_reg[CN0_IN_W-1]}}, cn0_q_reg};
      end
      S_WAIT_F: begin
        mul_a = cordic_angle;
        mul_b = {2'b00, mant_f1};
      end
      S_GAIN_F2: begin
        mul_a = ef_reg;
        mul_b = {2'b00, mant_f2};
      end
      S_TAKE_F1: gain_shift = shift_f1;
      S_TAKE_F2: gain_shift = shift_f2;
      S_A_F2_LO, S_A_F2_HI: addend = {{(SUM_W - FILT_W) {p_f2_reg[FILT_W-1]}}, p_f2_reg};
      S_F_K2_LO, S_F_K2_HI: addend = {{(SUM_W - FILT_W) {p_k2_reg[FILT_W-1]}}, p_k2_reg};
      S_F_F1_LO, S_F_F1_HI: addend = {{(SUM_W - FILT_W) {p_f1_reg[FILT_W-1]}}, p_f1_reg};
      S_F_A_LO, S_F_A_HI: addend = {{(SUM_W - FILT_W) {a_reg[FILT_W-1]}}, a_reg};
      S_V_K1_LO, S_V_K1_HI: addend = {{(SUM_W - FILT_W) {p_k1_reg[FILT_W-1]}}, p_k1_reg};
      S_WAIT_DLL: begin
        div_start = !div_busy;
        div_numer = {{(DIV_NUM_W - AID_W) {1'b0}}, aid_num_reg};
        div_denom = `MW_AID_DIV;
      end
      S_GAIN_D: begin
        mul_a = {{(MUL_A_W - D_W) {d_reg[D_W-1]}}, d_reg};
        mul_b = {2'b00, mant_d};
      end
      S_TAKE_DLL: gain_shift = shift_d;
      S_DLL_LO, S_DLL_HI: addend = {{(SUM_W - FRAC_W) {1'b0}}, dfrac_reg};
      S_BLOCK_SI: begin
        mul_a = {{(MUL_A_W - BLK_W) {si_reg[BLK_W-1]}}, si_reg};
        mul_b = {{(MUL_B_W - BLK_W) {si_reg[BLK_W-1]}}, si_reg};
      end
      S_BLOCK_SQ: begin
        mul_a = {{(MUL_A_W - BLK_W) {sq_reg[BLK_W-1]}}, sq_reg};
        mul_b = {{(MUL_B_W - BLK_W) {sq_reg[BLK_W-1]}}, sq_reg};
      end
      S_WAIT_AID: begin
        div_start = !div_busy;
        div_numer = {est_num_reg[31:0], 16'd0};
        div_denom = est_den_reg[31:0];
      end
      default: ;
    endcase
  end

  // step sequence
  always @(posedge clk) begin
    if (!rst_n) begin
      step_reg <= S_IDLE;
      done_reg <= 1'b0;
    end else begin
      done_reg <= 1'b0;
      case (step_reg)
        S_IDLE: if (start) step_reg <= S_CORDIC_E;
        S_WAIT_E, S_WAIT_L, S_WAIT_P, S_WAIT_F: if (!cordic_busy) step_reg <= step_reg + 1'b1;
        S_WAIT_DLL, S_WAIT_AID: if (!div_busy) step_reg <= step_reg + 1'b1;
        S_WAIT_CN0: if (!div_busy) step_reg <= S_CN0_TABLE;
        S_GAIN_D_WAIT: step_reg <= S_TAKE_DLL;
        S_FINISH: begin
          step_reg <= S_IDLE;
          done_reg <= 1'b1;
        end
        default: step_reg <= step_reg + 1'b1;
      endcase
    end
  end

  // arithmetic and state update
  always @(posedge clk) begin
    case (step_reg)
      S_IDLE: begin
        if (start) begin
          locked_start_reg <= !seed && in_locked;
          bitsync_start_reg <= !seed && in_bitsync;
          lock_lost_reg <= 1'b0;
          declared_reg <= 1'b0;
          nav_push_reg <= 1'b0;
          estimate_reg <= 1'b0;
          init_carr_reg <= seed ? init_carr : in_init_carr;
          init_code_reg <= seed ? init_code : in_init_code;
          a_reg <= seed ? {FILT_W{1'b0}} : in_a;
          f_reg <= seed ? {FILT_W{1'b0}} : in_f;
          rem_reg <= seed ? {REM_W{1'b0}} : in_rem;
          dfrac_reg <= seed ? {FRAC_W{1'b0}} : in_dfrac;
          ip_prev_reg <= seed ? {ACC_W{1'b0}} : in_ip_prev;
          qp_prev_reg <= seed ? {ACC_W{1'b0}} : in_qp_prev;
          prev_valid_reg <= !seed && in_prev_valid;
          li_reg <= seed ? {LOCKF_W{1'b0}} : in_li;
          lq_reg <= seed ? {LOCKF_W{1'b0}} : in_lq;
          lcount_reg <= seed ? {COUNT_W{1'b0}} : in_lcount;
          locked_reg <= !seed && in_locked;
          ms_reg <= seed ? {MS_W{1'b0}} : in_ms;
          hist_reg <= seed ? {HIST_W{1'b0}} : in_hist;
          hmax_reg <= seed ? {COUNT_W{1'b0}} : in_hmax;
          hbin_reg <= seed ? {MS_W{1'b0}} : in_hbin;
          bitsync_reg <= !seed && in_bitsync;
          nav_i_reg <= seed ? {NAV_W{1'b0}} : in_nav_i;
          nav_q_reg <= seed ? {NAV_W{1'b0}} : in_nav_q;
          nav_on_reg <= !seed && in_nav_on;
          si_reg <= seed ? {BLK_W{1'b0}} : in_si;
          sq_reg <= seed ? {BLK_W{1'b0}} : in_sq;
          w_reg <= seed ? {WIDE_W{1'b0}} : in_w;
          blk_ok_reg <= seed || in_blk_ok;
          nblk_reg <= seed ? {COUNT_W{1'b0}} : in_nblk;
          nb_reg <= seed ? {NB_W{1'b0}} : in_nb;
          wb_reg <= seed ? {WB_W{1'b0}} : in_wb;
          cn0_reg <= seed ? {CN0_W{1'b0}} : in_cn0;
        end
      end

      // envelopes and the DLL ratio
      S_WAIT_E: if (!cordic_busy) early_reg <= cordic_magnitude;
      S_WAIT_L: if (!cordic_busy) late_reg <= cordic_magnitude;
      S_ENVELOPE: begin
        el_sum_reg  <= {1'b0, early_reg} + {1'b0, late_reg};
        el_diff_reg <= $signed({1'b0, early_reg}) - $signed({1'b0, late_reg});
      end
      S_ABS: begin
        el_abs_reg <= el_diff_reg[MAG_W] ? -el_diff_reg : el_diff_reg;
        el_neg_reg <= el_diff_reg[MAG_W];
      end

      // cross and dot of successive prompts
      S_DIV_DLL: prod_a_reg <= mul_product[XPROD_W-1:0];
      S_TAKE_B:  prod_b_reg <= mul_product[XPROD_W-1:0];
      S_TAKE_C:  prod_c_reg <= mul_product[XPROD_W-1:0];
      S_TAKE_D:  prod_d_reg <= mul_product[XPROD_W-1:0];
      S_CROSS_LO: begin
        cross_reg[XLO_W-1:0] <= cross_lo[XLO_W-1:0];
        cross_borrow_reg <= cross_lo[XLO_W];
        dot_reg[XLO_W-1:0] <= dot_lo[XLO_W-1:0];
        dot_carry_reg <= dot_lo[XLO_W];
      end
      S_CROSS_HI: begin
        cross_reg[XPROD_W-1:XLO_W] <= prod_a_reg[XPROD_W-1:XLO_W] - prod_b_reg[XPROD_W-1:XLO_W]
            - {{(XPROD_W - XLO_W - 1) {1'b0}}, cross_borrow_reg};
        dot_reg[XPROD_W-1:XLO_W] <= prod_c_reg[XPROD_W-1:XLO_W] + prod_d_reg[XPROD_W-1:XLO_W]
            + {{(XPROD_W - XLO_W - 1) {1'b0}}, dot_carry_reg};
      end
      S_NORM: begin
        cross_norm_reg <= cross_shifted[CORDIC_IN_W-1:0];
        dot_norm_reg   <= dot_shifted[CORDIC_IN_W-1:0];
      end

      // phase error and its gain products
      S_WAIT_P:  if (!cordic_busy) ep_reg <= cordic_angle;
      S_GAIN_K1: p_k3_reg <= gain_scaled;
      S_GAIN_K2: begin
        abs_i_reg <= dump_ip[ACC_W-1] ? -dump_ip : dump_ip;
        abs_q_reg <= dump_qp[ACC_W-1] ? -dump_qp : dump_qp;
      end
      S_TAKE_K2: begin
        p_k2_reg <= gain_scaled;
        li_delta_reg <= $signed({1'b0, abs_i_reg, 8'd0}) - $signed({1'b0, li_reg});
        lq_delta_reg <= $signed({1'b0, abs_q_reg, 8'd0}) - $signed({1'b0, lq_reg});
      end
      S_TAKE_K1: begin
        p_k1_reg <= gain_scaled;
        li_step_reg <= li_step[LOCKF_W-1:0];
        lq_step_reg <= lq_step[LOCKF_W-1:0];
      end

      // lock detector and C/N0 inputs
      S_LOCK_FILT: begin
        li_reg <= li_reg + li_step_reg;
        lq_reg <= lq_reg + lq_step_reg;
      end
      S_CN0_IN: begin
        cn0_q_reg <= cn0_q;
        si_reg <= si_reg + {{(BLK_W - CN0_IN_W) {cn0_i[CN0_IN_W-1]}}, cn0_i};
        sq_reg <= sq_reg + {{(BLK_W - CN0_IN_W) {cn0_q[CN0_IN_W-1]}}, cn0_q};
      end
      S_LOCK_PASS: pass_reg <= li_scaled > mul_product[25:0];
      S_LOCK_COUNT: begin
        w_reg <= w_reg + mul_product[WIDE_W-1:0];
        if (!locked_start_reg) begin
          if (!pass_reg) begin
            lcount_reg <= {COUNT_W{1'b0}};
          end else if (lcount_inc >= {1'b0, lock_n_lock}) begin
            locked_reg <= 1'b1;
            lcount_reg <= {COUNT_W{1'b0}};
          end else begin
            lcount_reg <= lcount_inc[COUNT_W-1:0];
          end
        end else begin
          if (pass_reg) begin
            lcount_reg <= {COUNT_W{1'b0}};
          end else if (lcount_inc >= {1'b0, lock_n_loss}) begin
            locked_reg <= 1'b0;
            lcount_reg <= {COUNT_W{1'b0}};
            lock_lost_reg <= 1'b1;
          end else begin
            lcount_reg <= lcount_inc[COUNT_W-1:0];
          end
        end
      end
      S_CN0_QQ: w_reg <= w_reg + mul_product[WIDE_W-1:0];

      // frequency error and the FLL products
      S_WAIT_F:  if (!cordic_busy) ef_reg <= cordic_angle;
      S_TAKE_F1: p_f1_reg <= locked_start_reg ? {FILT_W{1'b0}} : gain_scaled;
      S_TAKE_F2: begin
        p_f2_reg <= locked_start_reg ? {FILT_W{1'b0}} : gain_scaled;
        sum_reg  <= {{(SUM_W - FILT_W) {a_reg[FILT_W-1]}}, a_reg};
      end

      // carrier filter
      S_A_K3_LO, S_A_F2_LO, S_F_K2_LO, S_F_F1_LO, S_F_A_LO, S_V_K1_LO, S_DLL_LO: begin
        sum_reg[LIMB_W-1:0] <= limb_lo[LIMB_W-1:0];
        carry_reg <= limb_lo[LIMB_W];
      end
      S_A_K3_HI, S_A_F2_HI, S_F_K2_HI, S_F_F1_HI, S_F_A_HI, S_V_K1_HI, S_DLL_HI: begin
        sum_reg[SUM_W-1:LIMB_W] <= limb_hi;
      end
      S_A_SAT: begin
        a_reg   <= sum_sat;
        sum_reg <= {{(SUM_W - FILT_W) {f_reg[FILT_W-1]}}, f_reg};
      end
      S_F_SAT: begin
        f_reg   <= sum_sat;
        sum_reg <= {{(SUM_W - FILT_W) {sum_sat[FILT_W-1]}}, sum_sat};
      end
      S_V_SAT: cw_reg <= sum_sat[FILT_W-1:FILT_W-CW_W];

      // carrier aiding
      S_AID_SUM:
      aid_sum_reg <= {{(AID_W - CW_W) {cw_reg[CW_W-1]}}, cw_reg} + {{(AID_W - REM_W) {1'b0}}, rem_reg};
      S_AID_NUM: aid_num_reg <= aid_sum_reg + AID_OFFSET;
      S_WAIT_DLL: begin
        if (!div_busy) begin
          if (el_sum_reg == {(MAG_W + 1) {1'b0}}) d_reg <= {D_W{1'b0}};
          else if (el_neg_reg) d_reg <= -$signed({1'b0, div_quot[D_W-2:0]});
          else d_reg <= $signed({1'b0, div_quot[D_W-2:0]});
        end
      end

      // code filter
      S_TAKE_DLL: sum_reg <= {{(SUM_W - FILT_W) {gain_scaled[FILT_W-1]}}, gain_scaled};
      S_DLL_SPLIT: begin
        di_reg <= sum_reg[FRAC_W+DI_W-1:FRAC_W];
        dfrac_reg <= sum_reg[FRAC_W-1:0];
      end

      // bit sync and navigation sums
      S_BITSYNC: begin
        if (hist_update) begin
          hist_reg <= hist_written;
          hmax_reg <= hmax_next;
          if (hist_next > hmax_reg) hbin_reg <= ms_reg;
          if (hmax_next >= bitsync_n) begin
            bitsync_reg  <= 1'b1;
            declared_reg <= 1'b1;
          end
        end
        if (bitsync_start_reg) begin
          if (ms_reg == hbin_reg) begin
            nav_i_reg  <= {{(NAV_W - ACC_W) {dump_ip[ACC_W-1]}}, dump_ip};
            nav_q_reg  <= {{(NAV_W - ACC_W) {dump_qp[ACC_W-1]}}, dump_qp};
            nav_on_reg <= 1'b1;
          end else if (nav_on_reg) begin
            nav_i_reg <= nav_i_reg + {{(NAV_W - ACC_W) {dump_ip[ACC_W-1]}}, dump_ip};
            nav_q_reg <= nav_q_reg + {{(NAV_W - ACC_W) {dump_qp[ACC_W-1]}}, dump_qp};
          end
        end
        nav_push_reg <= bitsync_start_reg && nav_on_reg && (ms_reg == bit_last);
      end

      // C/N0 blocks and window
      S_BLOCK_SI:   block_end_reg <= (ms_reg == block_last);
      S_BLOCK_TAKE: square_reg <= mul_product[31:0];
      S_BLOCK_SUM:  square_reg <= square_reg + mul_product[31:0];
      S_BLOCK_END: begin
        block_used_reg <= block_end_reg && blk_ok_reg;
        square_shift_reg <= square_shifted[NB_W-1:0];
        w_shift_reg <= w_reg[WB_W-1:0] >> cn0_win;
        estimate_reg <= block_end_reg && blk_ok_reg && ((nblk_reg + 1'b1) >= (8'd1 << cn0_win));
        if (block_end_reg || declared_reg) begin
          si_reg <= {BLK_W{1'b0}};
          sq_reg <= {BLK_W{1'b0}};
          w_reg  <= {WIDE_W{1'b0}};
        end
        if (declared_reg) blk_ok_reg <= 1'b0;
        else if (block_end_reg) blk_ok_reg <= 1'b1;
      end
      S_EST_NUM: begin
        if (block_used_reg) begin
          nb_reg   <= nb_reg + square_shift_reg;
          wb_reg   <= wb_reg + w_shift_reg;
          nblk_reg <= nblk_reg + 1'b1;
        end
      end
      S_EST_DEN: begin
        est_num_reg <= $signed({1'b0, nb_reg}) - $signed({5'd0, wb_reg});
        wb20_reg <= {1'b0, wb_reg, 4'd0} + {3'd0, wb_reg, 2'd0};
      end

      // aiding quotient and the words
      // the aiding division runs for many clocks here, so the denominator is ready before the
      // C/N0 division takes it
      S_WAIT_AID: begin
        est_den_reg <= $signed({2'b00, wb20_reg}) - $signed({3'd0, nb_reg});
        if (!div_busy) begin
          q_reg   <= div_quot[Q_W-1:0] - AID_BIAS;
          rem_reg <= div_rem[REM_W-1:0];
        end
      end
      S_WORD_SUM: begin
        if (estimate_reg) begin
          nb_reg   <= {NB_W{1'b0}};
          wb_reg   <= {WB_W{1'b0}};
          nblk_reg <= {COUNT_W{1'b0}};
        end
        carr_word_reg <= init_carr_reg + {{(`MW_NCO_W - CW_W) {cw_reg[CW_W-1]}}, cw_reg};
        code_word_reg <= init_code_reg + {{(`MW_NCO_W - Q_W) {q_reg[Q_W-1]}}, q_reg};
      end
      S_WORD_CODE: code_word_reg <= code_word_reg + {{(`MW_NCO_W - DI_W) {di_reg[DI_W-1]}}, di_reg};

      // C/N0 estimate
      S_WAIT_CN0: begin
        if (estimate_reg) begin
          if (!est_num_pos) cn0_reg <= {CN0_W{1'b0}};
          else if (!est_den_pos) cn0_reg <= {CN0_W{1'b1}};
        end
        cn0_pos_reg  <= lead_pos;
        cn0_mant_reg <= lead_aligned[45:41];
        cn0_zero_reg <= (div_quot == {DIV_NUM_W{1'b0}});
      end
      S_CN0_TABLE: begin
        if (estimate_reg && est_num_pos && est_den_pos) begin
          if (cn0_zero_reg || cn0_sum[12]) cn0_reg <= {CN0_W{1'b0}};
          else cn0_reg <= {{(CN0_W - 12) {1'b0}}, cn0_sum[11:0]};
        end
      end

      // end of the dump
      S_FINISH: begin
        ip_prev_reg <= dump_ip;
        qp_prev_reg <= dump_qp;
        prev_valid_reg <= 1'b1;
        ms_reg <= (ms_reg == LAST_MS) ? {MS_W{1'b0}} : ms_reg + 1'b1;
      end
      default: ;
    endcase
  end

  assign done = done_reg;
  assign state_out = {
    init_carr_reg,
    init_code_reg,
    a_reg,
    f_reg,
    rem_reg,
    dfrac_reg,
    ip_prev_reg,
    qp_prev_reg,
    prev_valid_reg,
    li_reg,
    lq_reg,
    lcount_reg,
    locked_reg,
    ms_reg,
    hist_reg,
    hmax_reg,
    hbin_reg,
    bitsync_reg,
    nav_i_reg,
    nav_q_reg,
    nav_on_reg,
    si_reg,
    sq_reg,
    w_reg,
    blk_ok_reg,
    nblk_reg,
    nb_reg,
    wb_reg,
    cn0_reg
  };
  assign upd_carr = carr_word_reg;
  assign upd_code = code_word_reg;
  assign locked = locked_reg;
  assign bitsync = bitsync_reg;
  assign cn0 = cn0_reg;
  assign lock_lost = lock_lost_reg;
  assign nav_push = nav_push_reg;
  assign nav_i = nav_i_reg;
  assign nav_q = nav_q_reg;

  function fits_cordic;
    input signed [XPROD_W-1:0] value;
    input integer shift;
    reg signed [XPROD_W-1:0] upper;
    begin
      upper = value >>> (CORDIC_IN_W - 1 + shift);
      fits_cordic = (upper == {XPROD_W{1'b0}}) || (upper == {XPROD_W{1'b1}});
    end
  endfunction

endmodule
