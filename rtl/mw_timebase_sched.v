`include "mw_defs.vh"

module mw_timebase_sched #(
    parameter DIST_W = 33,
    parameter QUARTER_W = 25
) (
    input wire clk,
    input wire rst_n,

    input wire                  smp_valid,
    input wire [`MW_TICK_W-1:0] tick,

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
    input  wire                       edge_stb,
    output wire                       step_now,

    output wire [`MW_PERIOD_MS_W-1:0] act_period_ms,
    output wire [       `MW_PS_W-1:0] act_cable_ps,
    output wire [       `MW_PS_W-1:0] act_user_ps,
    output wire [    `MW_WIDTH_W-1:0] act_width,
    output wire [      QUARTER_W-1:0] quarter,
    output wire [               31:0] quarter_neg,

    output wire        epoch_stb,
    output wire        epoch_empty,
    output wire [31:0] epoch_count,

    input  wire                  disc_done,
    input  wire                  forming,
    input  wire                  drop_done,
    output wire                  form_start,
    output wire [`MW_TICK_W-1:0] boundary,
    output wire [    DIST_W-1:0] distance
);

  localparam PTICK_W = 27;

  localparam [46:0] RUN_LEAD = 47'd81840;
  localparam [PTICK_W-1:0] TICKS_PER_MS = 27'd81840;
  localparam [QUARTER_W-1:0] TICKS_PER_QUARTER_MS = 25'd20460;
  localparam [QUARTER_W-1:0] SETTLE_MARGIN = 25'd82096;
  localparam [DIST_W-1:0] EMPTY_WAIT = 33'd8184;

  reg running_reg;
  reg due_reg;
  reg init_wait_reg;
  reg edge_seen_reg;
  reg settled_reg;
  reg solved_reg;
  reg recheck_reg;
  reg [`MW_TICK_W-1:0] bnd_reg;
  reg [DIST_W-1:0] dist_reg;

  assign step_now = edge_stb && shd_step_arm && running_reg;

  // active copies and period-derived constants
  reg  [`MW_PERIOD_MS_W-1:0] act_period_reg;
  reg  [       `MW_PS_W-1:0] act_cable_reg;
  reg  [       `MW_PS_W-1:0] act_user_reg;
  reg  [    `MW_WIDTH_W-1:0] act_width_reg;
  reg  [        PTICK_W-1:0] period_ticks_reg;
  reg  [        PTICK_W-1:0] period_ticks_m1_reg;
  reg  [      QUARTER_W-1:0] quarter_reg;
  reg  [      QUARTER_W-1:0] settle_thr_reg;
  reg  [          PTICK_W:0] retreat_thr_reg;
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
      retreat_thr_reg     <= 28'd102382096;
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
      retreat_thr_reg     <= {1'b0, period_ticks_reg} + {3'd0, settle_thr_reg};
      quarter_neg_reg     <= 32'd0 - {{(32 - QUARTER_W) {1'b0}}, quarter_next};
    end
  end

  assign act_period_ms = act_period_reg;
  assign act_cable_ps = act_cable_reg;
  assign act_user_ps = act_user_reg;
  assign act_width = act_width_reg;
  assign quarter = quarter_reg;
  assign quarter_neg = quarter_neg_reg;

  // start check: START - T(R), read as signed
  reg  [`MW_TICK_W-1:0] run_diff_reg;
  reg                   run_ok_reg;
  wire                  run_start = chk2_reg && run_ok_reg;

  assign run_err_evt = chk2_reg && !run_ok_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      chk1_reg     <= 1'b0;
      chk2_reg     <= 1'b0;
      run_diff_reg <= {`MW_TICK_W{1'b0}};
      run_ok_reg   <= 1'b0;
    end else begin
      chk1_reg <= run_take;
      chk2_reg <= chk1_reg;
      if (run_take) begin
        run_diff_reg <= start_tick - tick;
      end
      if (chk1_reg) begin
        run_ok_reg <= !run_diff_reg[`MW_TICK_W-1] && (run_diff_reg[`MW_TICK_W-2:0] >= RUN_LEAD);
      end
    end
  end

  // boundary and distance to it
  reg  [PTICK_W-1:0] armed_ticks_reg;
  reg  [  PTICK_W:0] armed_thr_reg;
  wire move_ok = running_reg && !init_wait_reg && !recheck_reg;
  wire armed_back = move_ok && due_reg;
  wire [PTICK_W-1:0] back_ticks = armed_back ? armed_ticks_reg : period_ticks_reg;
  wire [PTICK_W:0] back_thr = armed_back ? armed_thr_reg : retreat_thr_reg;
  wire [DIST_W-1:0] dist_empty = dist_reg + EMPTY_WAIT;
  wire dist_short = dist_reg[DIST_W-1] ||
      (dist_reg[DIST_W-2:0] < {{(DIST_W - 1 - QUARTER_W) {1'b0}}, settle_thr_reg});
  wire dist_long = !dist_reg[DIST_W-1] &&
      (dist_reg[DIST_W-2:0] >= {{(DIST_W - 2 - PTICK_W) {1'b0}}, back_thr});
  wire bnd_reached = init_wait_reg ? (tick == bnd_reg) :
      (dist_reg[DIST_W-1] || (dist_reg == {DIST_W{1'b0}}));
  wire wait_over = !init_wait_reg && (dist_empty[DIST_W-1] || (dist_empty == {DIST_W{1'b0}}));
  wire epoch_due = running_reg && due_reg && !recheck_reg;
  wire epoch_fire = epoch_due && smp_valid && bnd_reached;
  wire empty_fire = epoch_due && !smp_valid && wait_over;
  wire adv_active = running_reg && !due_reg && edge_seen_reg && !settled_reg && !recheck_reg;
  wire retreat_do = move_ok && (due_reg || adv_active) && dist_long;
  wire advance_do = adv_active && dist_short;
  wire settle_do = adv_active && !dist_short && !dist_long;
  wire recheck_skip = recheck_reg && due_reg && dist_short;

  assign form_start = running_reg && edge_seen_reg && settled_reg && solved_reg && !forming;

  // the distance counts down by one a clock, and by D more at a step
  wire [DIST_W-1:0] step_ext = step_now ? {{(DIST_W - `MW_STEP_W) {shd_step[`MW_STEP_W-1]}}, shd_step} :
      {DIST_W{1'b0}};
  wire [DIST_W-1:0] dist_count = dist_reg + ~step_ext;
  wire [DIST_W-1:0] dist_advance = dist_reg + {{(DIST_W - PTICK_W) {1'b0}}, period_ticks_m1_reg};
  wire [DIST_W-1:0] dist_retreat = dist_reg + ~{{(DIST_W - PTICK_W) {1'b0}}, back_ticks};

  // an armed epoch keeps its own period, whatever its edge copies
  always @(posedge clk) begin
    if (!rst_n) begin
      armed_ticks_reg <= 27'd81840000;
      armed_thr_reg   <= 28'd102382096;
    end else if (run_start || settle_do) begin
      armed_ticks_reg <= period_ticks_reg;
      armed_thr_reg   <= retreat_thr_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      bnd_reg       <= {`MW_TICK_W{1'b0}};
      dist_reg      <= {DIST_W{1'b0}};
      init_wait_reg <= 1'b0;
    end else if (run_take) begin
      bnd_reg <= start_tick;
    end else begin
      if (advance_do) begin
        bnd_reg <= bnd_reg + {{(`MW_TICK_W - PTICK_W) {1'b0}}, period_ticks_reg};
      end else if (retreat_do) begin
        bnd_reg <= bnd_reg - {{(`MW_TICK_W - PTICK_W) {1'b0}}, back_ticks};
      end
      if (run_start) begin
        init_wait_reg <= 1'b1;
      end else if (init_wait_reg) begin
        if (bnd_reached) begin
          init_wait_reg <= 1'b0;
          dist_reg      <= {DIST_W{1'b1}};
        end
      end else if (advance_do) begin
        dist_reg <= dist_advance;
      end else if (retreat_do) begin
        dist_reg <= dist_retreat;
      end else begin
        dist_reg <= dist_count;
      end
    end
  end

  assign boundary = bnd_reg;
  assign distance = dist_reg;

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
      if (epoch_fire || empty_fire) begin
        epoch_count_reg <= epoch_count_reg + 32'd1;
      end

      if (run_start) begin
        running_reg <= 1'b1;
      end

      if (run_start || settle_do) begin
        due_reg <= 1'b1;
      end else if (epoch_fire || empty_fire || recheck_skip) begin
        due_reg <= 1'b0;
      end

      if (run_start || edge_stb || drop_done) begin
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
  assign epoch_stb = epoch_fire || empty_fire;
  assign epoch_empty = empty_fire;
  assign epoch_count = epoch_count_reg;

endmodule
