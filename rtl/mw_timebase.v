`include "mw_defs.vh"

module mw_timebase (
    input wire clk,
    input wire rst_n,

    input wire       s_sample_valid,
    input wire [1:0] s_sample_data,

    output wire                  smp_valid,
    output wire [           1:0] smp_data,
    output wire [`MW_TICK_W-1:0] tick,
    output wire                  cadence_evt,

    input  wire                  run_req,
    input  wire [`MW_TICK_W-1:0] start_tick,
    output wire                  running,
    output wire                  run_err_evt,

    input  wire [`MW_PERIOD_MS_W-1:0] shd_period_ms,
    input  wire [       `MW_PS_W-1:0] shd_cable_ps,
    input  wire [       `MW_PS_W-1:0] shd_user_ps,
    input  wire [    `MW_WIDTH_W-1:0] shd_width,
    input  wire [     `MW_STEP_W-1:0] shd_step,
    input  wire                       shd_step_arm,
    output wire                       step_evt,

    output wire [`MW_PERIOD_MS_W-1:0] act_period_ms,
    output wire [   `MW_WIDTH_W-1:0] act_width,

    output wire        epoch_stb,
    output wire [31:0] epoch_count,

    input wire                  disc_done,
    input wire [`MW_BIAS_W-1:0] disc_bias,
    input wire [`MW_RATE_W-1:0] disc_rate,
    input wire                  disc_holdover,

    input  wire                   edge_stb,
    output wire                   m_target_valid,
    output wire [ `MW_TICK_W-1:0] m_target_tick,
    output wire [`MW_TFRAC_W-1:0] m_target_frac,
    output wire                   clamp_evt,

    output wire                  tstep_stb,
    output wire [`MW_STEP_W-1:0] tstep_ticks
);

  localparam DIST_W = 33;
  localparam OFS_W = 96;
  localparam FORM_W = 8;
  localparam RP_W = 76;
  localparam PS_LO_W = 69;
  localparam PS_HI_W = 68;
  localparam PTICK_W = 27;
  localparam QUARTER_W = 25;

  localparam [31:0] RUN_LEAD = 32'd81840;
  localparam [PTICK_W-1:0] TICKS_PER_MS = 27'd81840;
  localparam [QUARTER_W-1:0] TICKS_PER_QUARTER_MS = 25'd20460;
  localparam [QUARTER_W-1:0] SETTLE_MARGIN = 25'd82096;
  localparam [7:0] AHEAD_MIN = 8'd130;
  localparam [50:0] PS_TO_TICK = 51'h5_5d0c_1f9e_0006;

  // formation schedule, clocks after the start
  localparam [FORM_W-1:0] F_MUL = 8'd1;
  localparam [FORM_W-1:0] F_ADD_RP = 8'd67;
  localparam [FORM_W-1:0] F_SUB_CABLE_HI = 8'd70;
  localparam [FORM_W-1:0] F_SUB_CABLE_LO = 8'd73;
  localparam [FORM_W-1:0] F_ADD_USER_HI = 8'd76;
  localparam [FORM_W-1:0] F_ADD_USER_LO = 8'd79;
  localparam [FORM_W-1:0] F_CMP_HIGH = 8'd82;
  localparam [FORM_W-1:0] F_CMP_LOW = 8'd85;
  localparam [FORM_W-1:0] F_CLAMP = 8'd88;
  localparam [FORM_W-1:0] F_TARGET_LO = 8'd89;
  localparam [FORM_W-1:0] F_TARGET_HI = 8'd90;
  localparam [FORM_W-1:0] F_EDGE_OFS = 8'd91;
  localparam [FORM_W-1:0] F_AHEAD = 8'd126;
  localparam [FORM_W-1:0] F_SEND = 8'd127;
  localparam [FORM_W-1:0] F_END = 8'd128;

  // sample framing and cadence
  reg       smp_valid_reg;
  reg [1:0] smp_data_reg;
  reg [2:0] gap_reg;
  reg       first_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      smp_valid_reg <= 1'b0;
      smp_data_reg  <= 2'b00;
      gap_reg       <= 3'd0;
      first_reg     <= 1'b1;
    end else begin
      smp_valid_reg <= s_sample_valid;
      smp_data_reg  <= s_sample_data;
      if (smp_valid_reg) begin
        gap_reg <= 3'd1;
      end else if (gap_reg != 3'd7) begin
        gap_reg <= gap_reg + 3'd1;
      end
      if (smp_valid_reg) begin
        first_reg <= 1'b0;
      end else if (run_req) begin
        first_reg <= 1'b1;
      end
    end
  end

  assign smp_valid = smp_valid_reg;
  assign smp_data = smp_data_reg;
  assign cadence_evt = smp_valid_reg && !first_reg && !run_req && (gap_reg != 3'd5);

  // state shared below
  reg running_reg;
  reg due_reg;
  reg init_wait_reg;
  reg edge_seen_reg;
  reg settled_reg;
  reg solved_reg;
  reg recheck_reg;
  reg forming_reg;
  reg [FORM_W-1:0] form_count_reg;
  reg drop_reg;
  reg [31:0] bnd_lo_reg;
  reg [15:0] bnd_hi_reg;
  reg bnd_carry_reg;
  reg [DIST_W-1:0] dist_reg;

  wire step_now = edge_stb && shd_step_arm && running_reg;

  // tick counter; the high part keeps a window of its neighbours from -2 to
  // +2, which shifts up on a carry and up or down on a step, so a step never
  // chains the low sum into a high-part adder. The low part keeps its next
  // value, and a step adds D to it with a 16-bit carry-select adder that also
  // gives the value after that. keep holds the pieces apart, because synthesis
  // would otherwise merge them into one slow chain.
  reg [31:0] tick_lo_reg;
  reg [31:0] lo_next_reg;
  reg [15:0] tick_hi_reg;
  reg [15:0] hi_plus_reg;
  reg [15:0] hi_minus_reg;
  reg [15:0] hi_plus2_reg;
  reg [15:0] hi_minus2_reg;

  (* keep *)
  wire lo_carry = &tick_lo_reg;
  (* keep *)
  wire [31:0] lo_inc = lo_next_reg + 32'd1;
  (* keep *)
  wire [15:0] hi_plus3 = hi_plus2_reg + 16'd1;
  (* keep *)
  wire [15:0] hi_minus3 = hi_minus2_reg - 16'd1;

  // step sums lo_next + D and lo_next + D + 1
  (* keep *)
  wire [16:0] step_low0 = {1'b0, lo_next_reg[15:0]} + {1'b0, shd_step[15:0]};
  (* keep *)
  wire [16:0] step_low1 = {1'b0, lo_next_reg[15:0]} + {1'b0, shd_step[15:0]} + 17'd1;
  (* keep *)
  wire [16:0] step_high0 = {1'b0, lo_next_reg[31:16]} + {1'b0, shd_step[31:16]};
  (* keep *)
  wire [16:0] step_high1 = {1'b0, lo_next_reg[31:16]} + {1'b0, shd_step[31:16]} + 17'd1;
  wire [16:0] step_high = step_low0[16] ? step_high1 : step_high0;
  wire [31:0] step_lo = {step_high[15:0], step_low0[15:0]};
  wire [31:0] step_lo_next = {step_low1[16] ? step_high1[15:0] : step_high0[15:0], step_low1[15:0]};
  wire step_negative = shd_step[`MW_STEP_W-1];

  // high-part move of T + 1 + D: when T + 1 wraps the low part, lo_next is 0
  // and the low sum cannot carry
  wire step_up = lo_carry ? !step_negative : (!step_negative && step_high[16]);
  wire step_down = !lo_carry && step_negative && !step_high[16];
  wire shift_up = step_now ? step_up : lo_carry;
  wire shift_down = step_now && step_down;

  always @(posedge clk) begin
    if (!rst_n) begin
      tick_lo_reg   <= 32'd0;
      lo_next_reg   <= 32'd1;
      tick_hi_reg   <= 16'd0;
      hi_plus_reg   <= 16'd1;
      hi_minus_reg  <= 16'hffff;
      hi_plus2_reg  <= 16'd2;
      hi_minus2_reg <= 16'hfffe;
    end else begin
      tick_lo_reg <= step_now ? step_lo : lo_next_reg;
      lo_next_reg <= step_now ? step_lo_next : lo_inc;
      if (shift_up) begin
        tick_hi_reg   <= hi_plus_reg;
        hi_plus_reg   <= hi_plus2_reg;
        hi_plus2_reg  <= hi_plus3;
        hi_minus_reg  <= tick_hi_reg;
        hi_minus2_reg <= hi_minus_reg;
      end else if (shift_down) begin
        tick_hi_reg   <= hi_minus_reg;
        hi_plus_reg   <= tick_hi_reg;
        hi_plus2_reg  <= hi_plus_reg;
        hi_minus_reg  <= hi_minus2_reg;
        hi_minus2_reg <= hi_minus3;
      end
    end
  end

  assign tick = {tick_hi_reg, tick_lo_reg};
  assign tstep_stb = step_now;
  assign step_evt = step_now;
  assign tstep_ticks = shd_step;

  // active copies and period-derived constants
  reg  [`MW_PERIOD_MS_W-1:0] act_period_reg;
  reg  [       `MW_PS_W-1:0] act_cable_reg;
  reg  [       `MW_PS_W-1:0] act_user_reg;
  reg  [    `MW_WIDTH_W-1:0] act_width_reg;
  reg  [        PTICK_W-1:0] period_ticks_reg;
  reg  [        PTICK_W-1:0] period_ticks_m1_reg;
  reg  [      QUARTER_W-1:0] quarter_reg;
  reg  [      QUARTER_W-1:0] settle_thr_reg;
  reg  [               31:0] quarter_neg_reg;

  reg                        chk1_reg;
  reg                        chk2_reg;
  wire                       run_take = run_req && !running_reg && !chk1_reg && !chk2_reg;
  wire                       copy_now = run_take || edge_stb;
  wire [`MW_PERIOD_MS_W-1:0] period_next = copy_now ? shd_period_ms : act_period_reg;
  wire [        PTICK_W-1:0] period_next_w = {{(PTICK_W - `MW_PERIOD_MS_W) {1'b0}}, period_next};
  wire [        PTICK_W-1:0] period_ticks_next = period_next_w * TICKS_PER_MS;
  wire [      QUARTER_W-1:0] quarter_next = period_next_w[QUARTER_W-1:0] * TICKS_PER_QUARTER_MS;

  always @(posedge clk) begin
    if (!rst_n) begin
      act_period_reg      <= `MW_RST_PERIOD;
      act_cable_reg       <= {`MW_PS_W{1'b0}};
      act_user_reg        <= {`MW_PS_W{1'b0}};
      act_width_reg       <= `MW_RST_WIDTH;
      period_ticks_reg    <= 27'd81840000;
      period_ticks_m1_reg <= 27'd81839999;
      quarter_reg         <= 25'd20460000;
      settle_thr_reg      <= 25'd20542096;
      quarter_neg_reg     <= 32'hfec7_cf20;
    end else begin
      if (copy_now) begin
        act_period_reg <= shd_period_ms;
        act_cable_reg  <= shd_cable_ps;
        act_user_reg   <= shd_user_ps;
        act_width_reg  <= shd_width;
      end
      period_ticks_reg    <= period_ticks_next;
      period_ticks_m1_reg <= period_ticks_next - 27'd1;
      quarter_reg         <= quarter_next;
      settle_thr_reg      <= quarter_next + SETTLE_MARGIN;
      quarter_neg_reg     <= 32'd0 - {{(32 - QUARTER_W) {1'b0}}, quarter_next};
    end
  end

  assign act_period_ms = act_period_reg;
  assign act_width = act_width_reg;

  // start check: START - T(R) over two limbs
  reg  [31:0] run_diff_lo_reg;
  reg         run_borrow_reg;
  reg  [15:0] run_tick_hi_reg;
  reg  [15:0] run_diff_hi_reg;
  reg         run_lo_ok_reg;
  wire [32:0] run_lo_sum = {1'b0, start_tick[31:0]} - {1'b0, tick_lo_reg};
  wire [15:0] run_hi_sum = bnd_hi_reg - run_tick_hi_reg - {15'd0, run_borrow_reg};
  wire        run_ok = !run_diff_hi_reg[15] && ((run_diff_hi_reg != 16'd0) || run_lo_ok_reg);
  wire        run_start = chk2_reg && run_ok;

  assign run_err_evt = chk2_reg && !run_ok;

  always @(posedge clk) begin
    if (!rst_n) begin
      chk1_reg        <= 1'b0;
      chk2_reg        <= 1'b0;
      run_diff_lo_reg <= 32'd0;
      run_borrow_reg  <= 1'b0;
      run_tick_hi_reg <= 16'd0;
      run_diff_hi_reg <= 16'd0;
      run_lo_ok_reg   <= 1'b0;
    end else begin
      chk1_reg <= run_take;
      chk2_reg <= chk1_reg;
      if (run_take) begin
        run_diff_lo_reg <= run_lo_sum[31:0];
        run_borrow_reg  <= run_lo_sum[32];
        run_tick_hi_reg <= tick_hi_reg;
      end
      if (chk1_reg) begin
        run_diff_hi_reg <= run_hi_sum;
        run_lo_ok_reg   <= run_diff_lo_reg >= RUN_LEAD;
      end
    end
  end

  // boundary and distance to it

  // the threshold is below 2^25, so only the low bits need a compare, which
  // is split in halves to keep it short ahead of the advance select
  (* keep *)
  wire dist_high_less = dist_reg[QUARTER_W-1:13] < settle_thr_reg[QUARTER_W-1:13];
  (* keep *)
  wire dist_high_equal = dist_reg[QUARTER_W-1:13] == settle_thr_reg[QUARTER_W-1:13];
  (* keep *)
  wire dist_low_less = dist_reg[12:0] < settle_thr_reg[12:0];
  wire dist_short = dist_reg[DIST_W-1] ||
      ((dist_reg[DIST_W-2:QUARTER_W] == {(DIST_W - 1 - QUARTER_W) {1'b0}}) &&
       (dist_high_less || (dist_high_equal && dist_low_less)));
  wire               bnd_reached = init_wait_reg ? (tick == {bnd_hi_reg, bnd_lo_reg}) :
                                   (dist_reg[DIST_W-1] || (dist_reg == {DIST_W{1'b0}}));
  wire epoch_fire = running_reg && due_reg && smp_valid_reg && bnd_reached && !recheck_reg;
  wire adv_active = running_reg && !due_reg && edge_seen_reg && !settled_reg && !recheck_reg;
  wire advance_do = adv_active && dist_short;
  wire settle_do = adv_active && !dist_short;
  wire recheck_skip = recheck_reg && due_reg && dist_short;
  wire form_start = running_reg && edge_seen_reg && settled_reg && solved_reg && !forming_reg;

  wire [DIST_W-1:0] step_ext = {{(DIST_W - `MW_STEP_W) {shd_step[`MW_STEP_W-1]}}, shd_step};
  // both sums are formed ahead of the compare so that it only selects
  (* keep *)
  wire [17:0] dist_down_low = {1'b0, dist_reg[16:0]} - 18'd1;
  (* keep *)
  wire [15:0] dist_down_high = dist_reg[DIST_W-1:17] - 16'd1;
  wire [DIST_W-1:0] dist_down = {
    dist_down_low[17] ? dist_down_high : dist_reg[DIST_W-1:17], dist_down_low[16:0]
  };
  // dist - 1 - D as a carry-select sum of a 17-bit and a 16-bit half
  wire [DIST_W-1:0] step_not = ~step_ext;
  (* keep *)
  wire [17:0] dist_step_low = {1'b0, dist_reg[16:0]} + {1'b0, step_not[16:0]};
  (* keep *)
  wire [15:0] dist_step_high0 = dist_reg[DIST_W-1:17] + step_not[DIST_W-1:17];
  (* keep *)
  wire [15:0] dist_step_high1 = dist_reg[DIST_W-1:17] + step_not[DIST_W-1:17] + 16'd1;
  wire [DIST_W-1:0] dist_step = {
    dist_step_low[17] ? dist_step_high1 : dist_step_high0, dist_step_low[16:0]
  };
  wire [DIST_W-1:0] dist_count = step_now ? dist_step : dist_down;
  wire [DIST_W-1:0] advance_ext = {{(DIST_W - PTICK_W) {1'b0}}, period_ticks_m1_reg};
  (* keep *)
  wire [17:0] dist_advance_low = {1'b0, dist_reg[16:0]} + {1'b0, advance_ext[16:0]};
  (* keep *)
  wire [15:0] dist_advance_high0 = dist_reg[DIST_W-1:17] + advance_ext[DIST_W-1:17];
  (* keep *)
  wire [15:0] dist_advance_high1 = dist_reg[DIST_W-1:17] + advance_ext[DIST_W-1:17] + 16'd1;
  wire [DIST_W-1:0] dist_advance = {
    dist_advance_low[17] ? dist_advance_high1 : dist_advance_high0, dist_advance_low[16:0]
  };
  wire [32:0] bnd_lo_sum = {1'b0, bnd_lo_reg} + {{(33 - PTICK_W) {1'b0}}, period_ticks_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      bnd_lo_reg    <= 32'd0;
      bnd_hi_reg    <= 16'd0;
      bnd_carry_reg <= 1'b0;
      dist_reg      <= {DIST_W{1'b0}};
      init_wait_reg <= 1'b0;
    end else if (run_take) begin
      bnd_lo_reg    <= start_tick[31:0];
      bnd_hi_reg    <= start_tick[47:32];
      bnd_carry_reg <= 1'b0;
    end else begin
      bnd_hi_reg <= bnd_hi_reg + {15'd0, bnd_carry_reg};
      if (advance_do) begin
        bnd_lo_reg    <= bnd_lo_sum[31:0];
        bnd_carry_reg <= bnd_lo_sum[32];
      end else begin
        bnd_carry_reg <= 1'b0;
      end
      if (run_start) begin
        init_wait_reg <= 1'b1;
      end else if (init_wait_reg) begin
        if (bnd_reached) begin
          init_wait_reg <= 1'b0;
          dist_reg      <= {DIST_W{1'b1}};
        end
      end else begin
        dist_reg <= advance_do ? dist_advance : dist_count;
      end
    end
  end

  // epoch and pulse cycle flags
  reg [31:0] epoch_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      running_reg     <= 1'b0;
      due_reg         <= 1'b0;
      edge_seen_reg   <= 1'b0;
      settled_reg     <= 1'b0;
      solved_reg      <= 1'b0;
      recheck_reg     <= 1'b0;
      epoch_count_reg <= 32'd0;
    end else begin
      recheck_reg <= step_now;
      if (epoch_fire) begin
        epoch_count_reg <= epoch_count_reg + 32'd1;
      end

      if (run_start) begin
        running_reg <= 1'b1;
      end

      if (run_start || settle_do) begin
        due_reg <= 1'b1;
      end else if (epoch_fire || recheck_skip) begin
        due_reg <= 1'b0;
      end

      if (run_start || edge_stb || (drop_reg && form_count_reg == F_END)) begin
        edge_seen_reg <= 1'b1;
      end else if (form_start) begin
        edge_seen_reg <= 1'b0;
      end

      if (settle_do) begin
        settled_reg <= 1'b1;
      end else if (form_start || run_start) begin
        settled_reg <= 1'b0;
      end

      if ((disc_done && running_reg) || recheck_skip) begin
        solved_reg <= 1'b1;
      end else if (form_start || run_start) begin
        solved_reg <= 1'b0;
      end
    end
  end

  assign running = running_reg;
  assign epoch_stb = epoch_fire;
  assign epoch_count = epoch_count_reg;

  // kept loop outputs, corrected by each step; the correction is added in
  // the clock after the step from a local copy of D, which is early enough
  // because no target forms before the schedule settles again
  reg  [`MW_BIAS_W-1:0] bias_reg;
  reg  [`MW_RATE_W-1:0] rate_reg;
  reg                   hold_reg;
  reg                   bias_fix_reg;
  reg  [`MW_STEP_W-1:0] bias_step_reg;

  (* keep *)
  wire [          16:0] bias_low = {1'b0, bias_reg[47:32]} + {1'b0, bias_step_reg[15:0]};
  (* keep *)
  wire [          15:0] bias_high0 = bias_reg[63:48] + bias_step_reg[31:16];
  (* keep *)
  wire [          15:0] bias_high1 = bias_reg[63:48] + bias_step_reg[31:16] + 16'd1;
  wire [          31:0] bias_stepped = {bias_low[16] ? bias_high1 : bias_high0, bias_low[15:0]};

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
        bias_reg[63:32] <= bias_stepped;
      end
    end
  end

  // target formation operands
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
      op_period_reg      <= act_period_reg;
      op_cable_reg       <= act_cable_reg;
      op_user_reg        <= act_user_reg;
      op_quarter_reg     <= quarter_reg;
      op_quarter_neg_reg <= quarter_neg_reg;
    end else if (forming_reg) begin
      if (form_count_reg == F_END) begin
        forming_reg    <= 1'b0;
        form_count_reg <= {FORM_W{1'b0}};
      end else begin
        form_count_reg <= form_count_reg + 8'd1;
      end
    end
  end

  // serial products: r P, and cable and user delay in ticks
  wire               mul_start = forming_reg && (form_count_reg == F_MUL);
  wire [   RP_W-1:0] rp_product;
  // the conversion floors away the low 16 bits of the low-half products
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PS_LO_W-1:0] cable_lo_product;
  wire [PS_LO_W-1:0] user_lo_product;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PS_HI_W-1:0] cable_hi_product;
  wire [PS_HI_W-1:0] user_hi_product;

  mw_timebase_mul #(
      .A_W     (`MW_PERIOD_MS_W + 1),
      .B_W     (`MW_RATE_W),
      .B_SIGNED(1)
  ) u_mul_rate (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (mul_start),
      .a      ({1'b0, op_period_reg}),
      .b      (op_rate_reg),
      .product(rp_product)
  );

  // picosecond values are split in 16-bit halves to keep each serial add short
  mw_timebase_mul #(
      .A_W     (17),
      .B_W     (51),
      .B_SIGNED(0)
  ) u_mul_cable_lo (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (mul_start),
      .a      ({1'b0, op_cable_reg[15:0]}),
      .b      (PS_TO_TICK),
      .product(cable_lo_product)
  );

  mw_timebase_mul #(
      .A_W     (16),
      .B_W     (51),
      .B_SIGNED(0)
  ) u_mul_cable_hi (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (mul_start),
      .a      (op_cable_reg[31:16]),
      .b      (PS_TO_TICK),
      .product(cable_hi_product)
  );

  mw_timebase_mul #(
      .A_W     (17),
      .B_W     (51),
      .B_SIGNED(0)
  ) u_mul_user_lo (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (mul_start),
      .a      ({1'b0, op_user_reg[15:0]}),
      .b      (PS_TO_TICK),
      .product(user_lo_product)
  );

  mw_timebase_mul #(
      .A_W     (16),
      .B_W     (51),
      .B_SIGNED(0)
  ) u_mul_user_hi (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (mul_start),
      .a      (op_user_reg[31:16]),
      .b      (PS_TO_TICK),
      .product(user_hi_product)
  );

  // offset sum, clamp compares and target, one 32-bit limb a clock
  wire [OFS_W-1:0] bias_w = {{16{op_bias_reg[63]}}, op_bias_reg, 16'd0};
  wire [OFS_W-1:0] rp_w = op_hold_reg ? {OFS_W{1'b0}} : {{(OFS_W - RP_W) {rp_product[RP_W-1]}}, rp_product};
  wire [OFS_W-1:0] cable_hi_w = {
    {(OFS_W - PS_HI_W) {cable_hi_product[PS_HI_W-1]}}, cable_hi_product
  };
  wire [OFS_W-1:0] cable_lo_w = {{(OFS_W - PS_LO_W + 16) {1'b0}}, cable_lo_product[PS_LO_W-1:16]};
  wire [OFS_W-1:0] user_hi_w = {{(OFS_W - PS_HI_W) {user_hi_product[PS_HI_W-1]}}, user_hi_product};
  wire [OFS_W-1:0] user_lo_w = {{(OFS_W - PS_LO_W + 16) {1'b0}}, user_lo_product[PS_LO_W-1:16]};
  wire [OFS_W-1:0] quarter_w = {{(48 - QUARTER_W) {1'b0}}, op_quarter_reg, 48'd0};
  wire [OFS_W-1:0] quarter_neg_w = {{16{op_quarter_neg_reg[31]}}, op_quarter_neg_reg, 48'd0};

  reg [OFS_W-1:0] offset_reg;
  reg limb_carry_reg;
  reg above_reg;
  reg below_reg;
  reg clamped_reg;
  reg [31:0] target_lo_reg;
  reg [15:0] target_hi_reg;
  reg [47:0] target_frac_reg;
  reg target_carry_reg;
  reg [DIST_W-1:0] edge_ofs_reg;
  reg [DIST_W-1:0] ahead_reg;
  reg target_valid_reg;
  reg clamp_evt_reg;

  reg [OFS_W-1:0] limb_x;
  reg [OFS_W-1:0] limb_y;
  reg limb_sub;
  reg [1:0] limb_index;
  reg limb_active;
  reg limb_to_offset;

  // operands are selected a clock ahead, for the next count, and held in
  // registers so that the adder reads them directly
  wire [FORM_W-1:0] form_next = form_count_reg + 8'd1;

  always @(*) begin
    limb_x         = offset_reg;
    limb_y         = {OFS_W{1'b0}};
    limb_sub       = 1'b0;
    limb_index     = 2'd0;
    limb_active    = 1'b0;
    limb_to_offset = 1'b1;
    if (forming_reg) begin
      if (form_next >= F_ADD_RP && form_next < F_SUB_CABLE_HI) begin
        limb_x      = bias_w;
        limb_y      = rp_w;
        limb_index  = form_next[1:0] - F_ADD_RP[1:0];
        limb_active = 1'b1;
      end else if (form_next >= F_SUB_CABLE_HI && form_next < F_SUB_CABLE_LO) begin
        limb_y      = cable_hi_w;
        limb_sub    = 1'b1;
        limb_index  = form_next[1:0] - F_SUB_CABLE_HI[1:0];
        limb_active = 1'b1;
      end else if (form_next >= F_SUB_CABLE_LO && form_next < F_ADD_USER_HI) begin
        limb_y      = cable_lo_w;
        limb_sub    = 1'b1;
        limb_index  = form_next[1:0] - F_SUB_CABLE_LO[1:0];
        limb_active = 1'b1;
      end else if (form_next >= F_ADD_USER_HI && form_next < F_ADD_USER_LO) begin
        limb_y      = user_hi_w;
        limb_index  = form_next[1:0] - F_ADD_USER_HI[1:0];
        limb_active = 1'b1;
      end else if (form_next >= F_ADD_USER_LO && form_next < F_CMP_HIGH) begin
        limb_y      = user_lo_w;
        limb_index  = form_next[1:0] - F_ADD_USER_LO[1:0];
        limb_active = 1'b1;
      end else if (form_next >= F_CMP_HIGH && form_next < F_CMP_LOW) begin
        limb_x         = quarter_w;
        limb_y         = offset_reg;
        limb_sub       = 1'b1;
        limb_index     = form_next[1:0] - F_CMP_HIGH[1:0];
        limb_active    = 1'b1;
        limb_to_offset = 1'b0;
      end else if (form_next >= F_CMP_LOW && form_next < F_CLAMP) begin
        limb_y         = quarter_w;
        limb_index     = form_next[1:0] - F_CMP_LOW[1:0];
        limb_active    = 1'b1;
        limb_to_offset = 1'b0;
      end
    end
  end

  wire [31:0] limb_x_word = limb_index == 2'd0 ? limb_x[31:0] : limb_index == 2'd1 ? limb_x[63:32] : limb_x[95:64];
  wire [31:0] limb_y_word = limb_index == 2'd0 ? limb_y[31:0] : limb_index == 2'd1 ? limb_y[63:32] : limb_y[95:64];

  reg [31:0] limb_x_reg;
  reg [31:0] limb_y_reg;
  reg limb_first_reg;
  reg limb_sub_reg;
  reg [1:0] limb_index_reg;
  reg limb_active_reg;
  reg limb_to_offset_reg;
  reg limb_low_cmp_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      limb_x_reg         <= 32'd0;
      limb_y_reg         <= 32'd0;
      limb_first_reg     <= 1'b0;
      limb_sub_reg       <= 1'b0;
      limb_index_reg     <= 2'd0;
      limb_active_reg    <= 1'b0;
      limb_to_offset_reg <= 1'b0;
      limb_low_cmp_reg   <= 1'b0;
    end else begin
      limb_x_reg         <= limb_x_word;
      limb_y_reg         <= limb_y_word ^ {32{limb_sub}};
      limb_first_reg     <= limb_index == 2'd0;
      limb_sub_reg       <= limb_sub;
      limb_index_reg     <= limb_index;
      limb_active_reg    <= limb_active && forming_reg;
      limb_to_offset_reg <= limb_to_offset;
      limb_low_cmp_reg   <= form_next >= F_CMP_LOW;
    end
  end

  wire limb_cin = limb_first_reg ? limb_sub_reg : limb_carry_reg;
  // carry-select halves, so the limb sum is two 16-bit chains
  (* keep *)
  wire [16:0] limb_low = {1'b0, limb_x_reg[15:0]} + {1'b0, limb_y_reg[15:0]} + {16'd0, limb_cin};
  (* keep *)
  wire [16:0] limb_high0 = {1'b0, limb_x_reg[31:16]} + {1'b0, limb_y_reg[31:16]};
  (* keep *)
  wire [16:0] limb_high1 = {1'b0, limb_x_reg[31:16]} + {1'b0, limb_y_reg[31:16]} + 17'd1;
  wire [32:0] limb_sum = {limb_low[16] ? limb_high1 : limb_high0, limb_low[15:0]};

  (* keep *)
  wire [16:0] target_low = {1'b0, bnd_lo_reg[15:0]} + {1'b0, offset_reg[63:48]};
  (* keep *)
  wire [16:0] target_high0 = {1'b0, bnd_lo_reg[31:16]} + {1'b0, offset_reg[79:64]};
  (* keep *)
  wire [16:0] target_high1 = {1'b0, bnd_lo_reg[31:16]} + {1'b0, offset_reg[79:64]} + 17'd1;
  wire [32:0] target_lo_sum = {target_low[16] ? target_high1 : target_high0, target_low[15:0]};
  wire [15:0] target_hi_sum = bnd_hi_reg + offset_reg[95:80] + {15'd0, target_carry_reg};
  (* keep *)
  wire [17:0] ahead_low = {1'b0, dist_reg[16:0]} + {1'b0, edge_ofs_reg[16:0]};
  (* keep *)
  wire [15:0] ahead_high0 = dist_reg[DIST_W-1:17] + edge_ofs_reg[DIST_W-1:17];
  (* keep *)
  wire [15:0] ahead_high1 = dist_reg[DIST_W-1:17] + edge_ofs_reg[DIST_W-1:17] + 16'd1;
  wire [DIST_W-1:0] ahead_sum = {ahead_low[17] ? ahead_high1 : ahead_high0, ahead_low[16:0]};
  wire ahead_ok = !ahead_reg[DIST_W-1] && ((ahead_reg[DIST_W-2:8] != {(DIST_W - 9) {1'b0}}) || (ahead_reg[7:0] >= AHEAD_MIN));

  always @(posedge clk) begin
    if (!rst_n) begin
      offset_reg       <= {OFS_W{1'b0}};
      limb_carry_reg   <= 1'b0;
      above_reg        <= 1'b0;
      below_reg        <= 1'b0;
      clamped_reg      <= 1'b0;
      target_lo_reg    <= 32'd0;
      target_hi_reg    <= 16'd0;
      target_frac_reg  <= 48'd0;
      target_carry_reg <= 1'b0;
      edge_ofs_reg     <= {DIST_W{1'b0}};
      ahead_reg        <= {DIST_W{1'b0}};
      target_valid_reg <= 1'b0;
      clamp_evt_reg    <= 1'b0;
      drop_reg         <= 1'b0;
    end else begin
      target_valid_reg <= 1'b0;
      clamp_evt_reg    <= 1'b0;
      if (limb_active_reg) begin
        limb_carry_reg <= limb_sum[32];
        if (limb_to_offset_reg) begin
          case (limb_index_reg)
            2'd0: offset_reg[31:0] <= limb_sum[31:0];
            2'd1: offset_reg[63:32] <= limb_sum[31:0];
            default: offset_reg[95:64] <= limb_sum[31:0];
          endcase
        end else if (limb_index_reg == 2'd2) begin
          if (limb_low_cmp_reg) begin
            below_reg <= limb_sum[31];
          end else begin
            above_reg <= limb_sum[31];
          end
        end
      end
      if (forming_reg) begin
        case (form_count_reg)
          F_CLAMP: begin
            clamped_reg <= above_reg || below_reg;
            if (above_reg) begin
              offset_reg <= quarter_w;
            end else if (below_reg) begin
              offset_reg <= quarter_neg_w;
            end
          end
          F_TARGET_LO: begin
            target_lo_reg    <= target_lo_sum[31:0];
            target_carry_reg <= target_lo_sum[32];
            target_frac_reg  <= offset_reg[47:0];
          end
          F_TARGET_HI: begin
            target_hi_reg <= target_hi_sum;
          end
          F_EDGE_OFS: begin
            edge_ofs_reg <= offset_reg[DIST_W+47:48] + {{(DIST_W - 1) {1'b0}}, offset_reg[47]};
          end
          F_AHEAD: begin
            ahead_reg <= ahead_sum;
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

  assign m_target_valid = target_valid_reg;
  assign m_target_tick = {target_hi_reg, target_lo_reg};
  assign m_target_frac = target_frac_reg;
  assign clamp_evt = clamp_evt_reg;

endmodule
