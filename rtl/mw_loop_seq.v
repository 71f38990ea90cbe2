`include "mw_defs.vh"

module mw_loop_seq #(
    parameter STATE_W   = 672,
    parameter GAIN_USED = 21,
    parameter OUTSIDE_W = `MW_FLL_OUTSIDE_W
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
    input wire        [          7:0] dump_tx_low,
    input wire        [  STATE_W-1:0] state_in,
    input wire        [OUTSIDE_W-1:0] outside_in,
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
    output wire        [OUTSIDE_W-1:0] outside_out,
    output wire        [`MW_NCO_W-1:0] upd_carr,
    output wire        [`MW_NCO_W-1:0] upd_code,
    output wire                        locked,
    output wire                        fll,
    output wire                        bitsync,
    output wire        [`MW_CN0_W-1:0] cn0,
    output wire                        lock_lost,
    output wire                        nav_push,
    output wire signed [         22:0] nav_i,
    output wire signed [         22:0] nav_q
);

  // state groups, in the order they are stored
  localparam ACC_W = `MW_ACC_W;
  localparam FILTER_W = 131;
  localparam LOCK_W = 62;
  localparam BITSYNC_W = 226;
  localparam CN0_STATE_W = 144;
  localparam TXL_W = 8;
  localparam FIELDS_W = 2 * `MW_NCO_W + FILTER_W + 2 * ACC_W + 1 + LOCK_W + BITSYNC_W + CN0_STATE_W + TXL_W;
  localparam [TXL_W-1:0] EPOCH_TXL = 8'd176;

  // datapath widths
  localparam ANGLE_W = 21;
  localparam MAG_W = 24;
  localparam CORDIC_IN_W = 22;
  localparam MUL_A_W = 21;
  localparam MUL_B_W = 18;
  localparam PROD_W = MUL_A_W + MUL_B_W;
  localparam XPROD_W = 38;
  localparam CW_W = 24;
  localparam AID_W = 26;
  localparam D_W = 18;
  localparam DI_W = 21;
  localparam Q_W = 16;
  localparam BLK_W = 17;
  localparam REM_W = `MW_AID_REM_W;
  localparam CN0_SHIFT = 7;
  localparam CN0_IN_W = `MW_ACC_W - CN0_SHIFT;
  localparam DIV_NUM_W = 48;
  localparam DIV_DEN_W = 32;

  generate
    if (STATE_W != FIELDS_W) begin : g_state_width
      // a state width that does not match the fields stops elaboration on purpose
      mw_loop_seq_state_width_mismatch u_mismatch ();
    end
  endgenerate

  // gain mantissas and the lock ratio
  wire [15:0] mant_k1 = cfg_pll_k1[15:0];
  wire [15:0] mant_k2 = cfg_pll_k2[15:0];
  wire [15:0] mant_k3 = cfg_pll_k3[15:0];
  wire [15:0] mant_f1 = cfg_fll_k1[15:0];
  wire [15:0] mant_f2 = cfg_fll_k2[15:0];
  wire [15:0] mant_d = cfg_dll_k[15:0];
  wire [7:0] lock_ratio = cfg_lock[11:4];

  // stored state as read
  wire [`MW_NCO_W-1:0] in_init_carr;
  wire [`MW_NCO_W-1:0] in_init_code;
  wire [FILTER_W-1:0] in_filter;
  wire [ACC_W-1:0] in_ip_prev;
  wire [ACC_W-1:0] in_qp_prev;
  wire in_prev_valid;
  wire [LOCK_W-1:0] in_lock;
  wire [BITSYNC_W-1:0] in_bitsync;
  wire [CN0_STATE_W-1:0] in_cn0;
  wire [TXL_W-1:0] in_tx_low;

  assign {in_init_carr, in_init_code, in_filter, in_ip_prev, in_qp_prev, in_prev_valid, in_lock,
          in_bitsync, in_cn0, in_tx_low} = state_in;

  // a dump that does not follow the last one by one code period (81,840 mod 2^8) is a gap
  wire [TXL_W-1:0] tx_step = dump_tx_low - in_tx_low;
  wire gap = !seed && in_prev_valid && (tx_step != EPOCH_TXL);

  // working state
  reg [`MW_NCO_W-1:0] init_carr_reg;
  reg [`MW_NCO_W-1:0] init_code_reg;
  reg signed [ACC_W-1:0] ip_prev_reg;
  reg signed [ACC_W-1:0] qp_prev_reg;
  reg prev_valid_reg;
  reg [TXL_W-1:0] tx_low_reg;

  // control of this dump
  reg [`MW_LSTEP_W-1:0] step_reg;
  reg done_reg;

  // words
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
  wire unused_div = &{1'b0, div_done, div_rem[DIV_DEN_W-1:REM_W]};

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

  // discriminators
  wire [MAG_W:0] el_sum;
  wire [MAG_W:0] el_abs;
  wire signed [CORDIC_IN_W-1:0] cross_norm;
  wire signed [CORDIC_IN_W-1:0] dot_norm;
  wire signed [ANGLE_W-1:0] ep;
  wire signed [ANGLE_W-1:0] ef_now;
  wire signed [ANGLE_W-1:0] ef;
  wire signed [ANGLE_W-1:0] ef_four;
  wire signed [D_W-1:0] d;
  wire [`MW_LMODE_W-1:0] mode_start;

  mw_loop_disc u_disc (
      .clk        (clk),
      .step       (step_reg),
      .wide       (mode_start == `MW_LMODE_WIDE),
      .cordic_busy(cordic_busy),
      .div_busy   (div_busy),
      .angle      (cordic_angle),
      .magnitude  (cordic_magnitude),
      .product    (mul_product[XPROD_W-1:0]),
      .ratio      (div_quot[D_W-2:0]),
      .el_sum     (el_sum),
      .el_abs     (el_abs),
      .cross_norm (cross_norm),
      .dot_norm   (dot_norm),
      .ep         (ep),
      .ef_now     (ef_now),
      .ef         (ef),
      .ef_four    (ef_four),
      .d          (d)
  );

  // phase-lock detector
  wire [LOCK_W-1:0] lock_state;
  wire locked_start;
  wire [17:0] lq_upper;
  wire hand_off;
  wire to_wide;

  mw_loop_lock #(
      .STATE_W  (LOCK_W),
      .OUTSIDE_W(OUTSIDE_W)
  ) u_lock (
      .clk         (clk),
      .step        (step_reg),
      .start       (start),
      .seed        (seed),
      .prev_valid  (prev_valid_reg),
      .state_in    (in_lock),
      .state_out   (lock_state),
      .outside_in  (outside_in),
      .outside_out (outside_out),
      .lock_alpha  (cfg_lock[3:0]),
      .lock_n_lock (cfg_lock[19:12]),
      .lock_n_loss (cfg_lock[27:20]),
      .dump_ip     (dump_ip),
      .dump_qp     (dump_qp),
      .product     (mul_product[25:0]),
      .ef          (ef_four),
      .mode_start  (mode_start),
      .locked_start(locked_start),
      .lq_upper    (lq_upper),
      .locked      (locked),
      .fll         (fll),
      .hand_off    (hand_off),
      .to_wide     (to_wide),
      .lock_lost   (lock_lost)
  );

  // carrier and code filters
  wire [FILTER_W-1:0] filter_state;
  wire [AID_W-1:0] aid_num;
  wire signed [CW_W-1:0] cw;
  wire signed [Q_W-1:0] q;
  wire signed [DI_W-1:0] di;

  mw_loop_filter #(
      .STATE_W(FILTER_W)
  ) u_filter (
      .clk       (clk),
      .step      (step_reg),
      .start     (start),
      .seed      (seed),
      .div_busy  (div_busy),
      .mode_start(mode_start),
      .hand_off  (hand_off),
      .to_wide   (to_wide),
      .state_in  (in_filter),
      .state_out (filter_state),
      .shift_k1  (cfg_pll_k1[20:16]),
      .shift_k2  (cfg_pll_k2[20:16]),
      .shift_k3  (cfg_pll_k3[20:16]),
      .shift_f1  (cfg_fll_k1[20:16]),
      .shift_f2  (cfg_fll_k2[20:16]),
      .shift_d   (cfg_dll_k[20:16]),
      .product   (mul_product),
      .quot      (div_quot[Q_W-1:0]),
      .rem       (div_rem[REM_W-1:0]),
      .aid_num   (aid_num),
      .cw        (cw),
      .q         (q),
      .di        (di)
  );

  // bit synchronization and navigation sums
  wire [BITSYNC_W-1:0] bitsync_state;
  wire [4:0] ms;
  wire [4:0] block_last;
  wire declared;

  mw_loop_bitsync #(
      .STATE_W(BITSYNC_W)
  ) u_bitsync (
      .clk         (clk),
      .step        (step_reg),
      .start       (start),
      .seed        (seed),
      .restart     (gap),
      .locked_start(locked_start),
      .state_in    (in_bitsync),
      .state_out   (bitsync_state),
      .bitsync_n   (cfg_bitsync_n),
      .dump_ip     (dump_ip),
      .dump_qp     (dump_qp),
      .ip_prev_sign(ip_prev_reg[ACC_W-1]),
      .prev_valid  (prev_valid_reg),
      .ms          (ms),
      .block_last  (block_last),
      .declared    (declared),
      .bitsync     (bitsync),
      .nav_push    (nav_push),
      .nav_i       (nav_i),
      .nav_q       (nav_q)
  );

  // C/N0 estimator
  // the sign of the prompt wipes the navigation bit, so a block across a bit edge keeps its power
  wire [CN0_IN_W-1:0] cn0_wipe = {CN0_IN_W{dump_ip[ACC_W-1]}};
  wire signed [CN0_IN_W-1:0] cn0_i = dump_ip[ACC_W-1:CN0_SHIFT] ^ cn0_wipe;
  wire signed [CN0_IN_W-1:0] cn0_q = dump_qp[ACC_W-1:CN0_SHIFT] ^ cn0_wipe;
  wire [CN0_STATE_W-1:0] cn0_state;
  wire signed [CN0_IN_W-1:0] cn0_q_held;
  wire signed [BLK_W-1:0] si;
  wire signed [BLK_W-1:0] sq;
  wire [31:0] est_num;
  wire [31:0] est_den;

  mw_loop_cn0 #(
      .STATE_W(CN0_STATE_W)
  ) u_cn0 (
      .clk          (clk),
      .step         (step_reg),
      .start        (start),
      .seed         (seed),
      .restart      (gap),
      .state_in     (in_cn0),
      .state_out    (cn0_state),
      .cn0_win      (cfg_cn0_win),
      .cn0_i        (cn0_i),
      .cn0_q        (cn0_q),
      .ms           (ms),
      .block_last   (block_last),
      .declared     (declared),
      .lock_declared(locked && !locked_start),
      .product      (mul_product[31:0]),
      .quot         (div_quot),
      .cn0_q_held   (cn0_q_held),
      .si           (si),
      .sq           (sq),
      .est_num      (est_num),
      .est_den      (est_den),
      .cn0          (cn0)
  );

  // operand selection
  always @(*) begin
    cordic_start = 1'b0;
    cordic_x = {dump_ie, 4'd0};
    cordic_y = {dump_qe, 4'd0};
    mul_a = ep;
    mul_b = {2'b00, mant_k3};
    div_start = 1'b0;
    div_numer = {{(DIV_NUM_W - MAG_W - 17) {1'b0}}, el_abs, 16'd0};
    div_denom = {{(DIV_DEN_W - MAG_W - 1) {1'b0}}, el_sum};
    case (step_reg)
      `MW_LSTEP_CORDIC_E: cordic_start = 1'b1;
      `MW_LSTEP_WAIT_E: begin
        cordic_start = !cordic_busy;
        cordic_x = {dump_il, 4'd0};
        cordic_y = {dump_ql, 4'd0};
      end
      `MW_LSTEP_WAIT_L: begin
        cordic_start = !cordic_busy;
        cordic_x = {dump_ip, 4'd0};
        cordic_y = {dump_qp, 4'd0};
      end
      `MW_LSTEP_ENVELOPE: begin
        mul_a = {{(MUL_A_W - ACC_W) {ip_prev_reg[ACC_W-1]}}, ip_prev_reg};
        mul_b = dump_qp;
      end
      `MW_LSTEP_ABS: begin
        mul_a = {{(MUL_A_W - ACC_W) {qp_prev_reg[ACC_W-1]}}, qp_prev_reg};
        mul_b = dump_ip;
      end
      `MW_LSTEP_DIV_DLL: begin
        div_start = 1'b1;
        mul_a = {{(MUL_A_W - ACC_W) {ip_prev_reg[ACC_W-1]}}, ip_prev_reg};
        mul_b = dump_ip;
      end
      `MW_LSTEP_TAKE_B: begin
        mul_a = {{(MUL_A_W - ACC_W) {qp_prev_reg[ACC_W-1]}}, qp_prev_reg};
        mul_b = dump_qp;
      end
      `MW_LSTEP_WAIT_P: begin
        cordic_start = !cordic_busy;
        cordic_x = dot_norm;
        cordic_y = cross_norm;
        mul_a = cordic_angle;
      end
      `MW_LSTEP_GAIN_K2: mul_b = {2'b00, mant_k2};
      `MW_LSTEP_GAIN_K1: mul_b = {2'b00, mant_k1};
      `MW_LSTEP_LOCK_MUL: begin
        mul_a = {3'd0, lq_upper};
        mul_b = {10'd0, lock_ratio};
      end
      `MW_LSTEP_CN0_IN: begin
        mul_a = {{(MUL_A_W - CN0_IN_W) {cn0_i[CN0_IN_W-1]}}, cn0_i};
        mul_b = {{(MUL_B_W - CN0_IN_W) {cn0_i[CN0_IN_W-1]}}, cn0_i};
      end
      `MW_LSTEP_LOCK_PASS: begin
        mul_a = {{(MUL_A_W - CN0_IN_W) {cn0_q_held[CN0_IN_W-1]}}, cn0_q_held};
        mul_b = {{(MUL_B_W - CN0_IN_W) {cn0_q_held[CN0_IN_W-1]}}, cn0_q_held};
      end
      `MW_LSTEP_WAIT_F: begin
        mul_a = ef_now;
        mul_b = {2'b00, mant_f1};
      end
      `MW_LSTEP_GAIN_F2: begin
        mul_a = ef;
        mul_b = {2'b00, mant_f2};
      end
      `MW_LSTEP_WAIT_DLL: begin
        div_start = !div_busy;
        div_numer = {{(DIV_NUM_W - AID_W) {1'b0}}, aid_num};
        div_denom = `MW_AID_DIV;
      end
      `MW_LSTEP_GAIN_D: begin
        mul_a = {{(MUL_A_W - D_W) {d[D_W-1]}}, d};
        mul_b = {2'b00, mant_d};
      end
      `MW_LSTEP_BLOCK_SI: begin
        mul_a = {{(MUL_A_W - BLK_W) {si[BLK_W-1]}}, si};
        mul_b = {{(MUL_B_W - BLK_W) {si[BLK_W-1]}}, si};
      end
      `MW_LSTEP_BLOCK_SQ: begin
        mul_a = {{(MUL_A_W - BLK_W) {sq[BLK_W-1]}}, sq};
        mul_b = {{(MUL_B_W - BLK_W) {sq[BLK_W-1]}}, sq};
      end
      `MW_LSTEP_WAIT_AID: begin
        div_start = !div_busy;
        div_numer = {est_num, 16'd0};
        div_denom = est_den;
      end
      default: ;
    endcase
  end

  // step sequence
  always @(posedge clk) begin
    if (!rst_n) begin
      step_reg <= `MW_LSTEP_IDLE;
      done_reg <= 1'b0;
    end else begin
      done_reg <= 1'b0;
      case (step_reg)
        `MW_LSTEP_IDLE: if (start) step_reg <= `MW_LSTEP_CORDIC_E;
        `MW_LSTEP_WAIT_E, `MW_LSTEP_WAIT_L, `MW_LSTEP_WAIT_P, `MW_LSTEP_WAIT_F:
        if (!cordic_busy) step_reg <= step_reg + 1'b1;
        `MW_LSTEP_WAIT_DLL, `MW_LSTEP_WAIT_AID: if (!div_busy) step_reg <= step_reg + 1'b1;
        `MW_LSTEP_WAIT_CN0: if (!div_busy) step_reg <= `MW_LSTEP_CN0_TABLE;
        `MW_LSTEP_GAIN_D_WAIT: step_reg <= `MW_LSTEP_TAKE_DLL;
        `MW_LSTEP_FINISH: begin
          step_reg <= `MW_LSTEP_IDLE;
          done_reg <= 1'b1;
        end
        default: step_reg <= step_reg + 1'b1;
      endcase
    end
  end

  // seeding, words and the end of the dump
  always @(posedge clk) begin
    case (step_reg)
      `MW_LSTEP_IDLE: begin
        if (start) begin
          init_carr_reg <= seed ? init_carr : in_init_carr;
          init_code_reg <= seed ? init_code : in_init_code;
          ip_prev_reg <= (seed || gap) ? {ACC_W{1'b0}} : in_ip_prev;
          qp_prev_reg <= (seed || gap) ? {ACC_W{1'b0}} : in_qp_prev;
          prev_valid_reg <= !seed && in_prev_valid && !gap;
        end
      end
      `MW_LSTEP_WORD_SUM: begin
        carr_word_reg <= init_carr_reg + {{(`MW_NCO_W - CW_W) {cw[CW_W-1]}}, cw};
        code_word_reg <= init_code_reg + {{(`MW_NCO_W - Q_W) {q[Q_W-1]}}, q};
      end
      `MW_LSTEP_WORD_CODE: code_word_reg <= code_word_reg + {{(`MW_NCO_W - DI_W) {di[DI_W-1]}}, di};
      `MW_LSTEP_FINISH: begin
        ip_prev_reg <= dump_ip;
        qp_prev_reg <= dump_qp;
        prev_valid_reg <= 1'b1;
        tx_low_reg <= dump_tx_low;
      end
      default: ;
    endcase
  end

  assign done = done_reg;
  assign state_out = {
    init_carr_reg,
    init_code_reg,
    filter_state,
    ip_prev_reg,
    qp_prev_reg,
    prev_valid_reg,
    lock_state,
    bitsync_state,
    cn0_state,
    tx_low_reg
  };
  assign upd_carr = carr_word_reg;
  assign upd_code = code_word_reg;

endmodule
