`include "mw_defs.vh"

module mw_timebase_chk #(
    parameter int DIST_W = 33,
    parameter int QUARTER_W = 25
) (
    input logic clk,
    input logic rst_n,

    input logic                  smp_valid,
    input logic [`MW_TICK_W-1:0] tick,
    input logic                  cadence_evt,
    input logic                  running,
    input logic                  run_err_evt,

    input logic [`MW_PERIOD_MS_W-1:0] shd_period_ms,
    input logic [`MW_PERIOD_MS_W-1:0] act_period_ms,

    input logic                  epoch_stb,
    input logic                  epoch_empty,
    input logic                  edge_stb,
    input logic                  m_target_valid,
    input logic [`MW_TICK_W-1:0] m_target_tick,
    input logic                  clamp_evt,
    input logic                  drop_evt,
    input logic                  tstep_stb,
    input logic [`MW_STEP_W-1:0] tstep_ticks,

    input logic                 init_wait_reg,
    input logic                 due_reg,
    input logic                 recheck_reg,
    input logic [         47:0] bnd_reg,
    input logic [   DIST_W-1:0] dist_reg,
    input logic [QUARTER_W-1:0] settle_thr_reg,
    input logic [         26:0] period_ticks_reg,
    input logic                 settle_do,
    input logic                 advance_do,
    input logic                 retreat_do,
    input logic [QUARTER_W-1:0] op_quarter_reg,
    input logic [         95:0] offset_reg
);

  localparam logic [47:0] TicksPerMs = 48'd81840;
  localparam logic [47:0] ThrPeriodPerMs = 48'd102300;
  localparam logic [47:0] ThrMargin = 48'd82096;

  logic                       target_open_reg;
  logic                       armed_step_reg;
  logic                       running_q;
  logic [`MW_PERIOD_MS_W-1:0] armed_period_reg;
  logic [               47:0] armed_far;
  logic [DIST_W-1:0] dist_expected;
  logic [      47:0] target_ahead;
  logic [      47:0] step_ext;
  logic [      95:0] quarter_full;

  assign dist_expected = DIST_W'(bnd_reg - tick);
  assign target_ahead = m_target_tick - tick;
  assign step_ext = {{(48 - `MW_STEP_W) {tstep_ticks[`MW_STEP_W-1]}}, tstep_ticks};
  assign quarter_full = {23'd0, op_quarter_reg, 48'd0};

  // target sent, edge not yet seen
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      target_open_reg <= 1'b0;
    end else if (m_target_valid) begin
      target_open_reg <= 1'b1;
    end else if (edge_stb) begin
      target_open_reg <= 1'b0;
    end
  end

  // time step seen since the pending epoch was armed
  always_ff @(posedge clk) begin
    if (!rst_n || !due_reg) begin
      armed_step_reg <= 1'b0;
    end else if (tstep_stb) begin
      armed_step_reg <= 1'b1;
    end
  end

  // period of the pending epoch, taken when it is armed
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running_q        <= 1'b0;
      armed_period_reg <= '0;
    end else begin
      running_q <= running;
      if (settle_do || (running && !running_q)) begin
        armed_period_reg <= act_period_ms;
      end
    end
  end

  assign armed_far = ThrPeriodPerMs * 48'(armed_period_reg) + ThrMargin;

  // tick counter and steps
  a_tick_advance :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> tick == $past(
      tick
  ) + 48'd1 + ($past(
      tstep_stb
  ) ? $past(
      step_ext
  ) : 48'd0));
  a_step_at_edge :
  assert property (@(posedge clk) disable iff (!rst_n) tstep_stb |-> edge_stb && running);

  // schedule
  a_run_or_error :
  assert property (@(posedge clk) disable iff (!rst_n) run_err_evt |-> !running);
  a_cadence_with_sample :
  assert property (@(posedge clk) disable iff (!rst_n) cadence_evt |-> smp_valid);
  a_epoch_with_sample :
  assert property (@(posedge clk) disable iff (!rst_n)
      epoch_stb && !epoch_empty |-> smp_valid && running && due_reg);
  a_empty_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
      epoch_empty |-> epoch_stb && !smp_valid && running && due_reg && $signed(
      tick - bnd_reg
  ) >= 8184);
  a_empty_after_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      running && due_reg && !init_wait_reg && !recheck_reg && $signed(
      tick - bnd_reg
  ) >= 8184 |-> epoch_stb);
  a_epoch_at_or_after :
  assert property (@(posedge clk) disable iff (!rst_n) epoch_stb |-> $signed(bnd_reg - tick) <= 0);
  a_dist_tracks_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
      running && !init_wait_reg |-> dist_reg == dist_expected);
  a_settled_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) settle_do |-> $signed(
      dist_reg
  ) >= $signed(
      {{(DIST_W - QUARTER_W) {1'b0}}, settle_thr_reg}
  ));
  a_settled_first :
  assert property (@(posedge clk) disable iff (!rst_n) settle_do |-> $signed(
      dist_reg
  ) < $signed(
      {{(DIST_W - QUARTER_W) {1'b0}}, settle_thr_reg}
  ) + $signed(
      {{(DIST_W - 27) {1'b0}}, period_ticks_reg}
  ));
  a_retreat_alone :
  assert property (@(posedge clk) disable iff (!rst_n) retreat_do |-> !settle_do && !advance_do && !epoch_stb);
  a_armed_retreat_after_step :
  assert property (@(posedge clk) disable iff (!rst_n) retreat_do && due_reg |-> armed_step_reg);
  a_armed_retreat_own_period :
  assert property (@(posedge clk) disable iff (!rst_n)
      retreat_do && due_reg |=> bnd_reg == $past(bnd_reg) - TicksPerMs * 48'($past(armed_period_reg)));
  a_armed_retreat_far :
  assert property (@(posedge clk) disable iff (!rst_n)
      retreat_do && due_reg |-> !dist_reg[DIST_W-1] && 48'(dist_reg) >= armed_far);
  a_armed_far_retreats :
  assert property (@(posedge clk) disable iff (!rst_n)
      running && due_reg && !init_wait_reg && !recheck_reg && !dist_reg[DIST_W-1] &&
      48'(dist_reg) >= armed_far |-> retreat_do);
  a_skip_no_epoch :
  assert property (@(posedge clk) disable iff (!rst_n) advance_do |-> !epoch_stb && !due_reg);
  a_period_copy :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      edge_stb
  ) && $past(
      rst_n
  ) |-> act_period_ms == $past(
      shd_period_ms
  ));

  // targets: one per edge, ahead of T, within a quarter period
  a_one_target_per_edge :
  assert property (@(posedge clk) disable iff (!rst_n) m_target_valid |-> !target_open_reg);
  a_edge_after_target :
  assert property (@(posedge clk) disable iff (!rst_n) edge_stb |-> target_open_reg);
  a_target_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_target_valid |-> !target_ahead[47] && target_ahead >= 48'd127);
  a_offset_clamped :
  assert property (@(posedge clk) disable iff (!rst_n) m_target_valid |-> $signed(
      offset_reg
  ) <= $signed(
      quarter_full
  ) && $signed(
      offset_reg
  ) >= -$signed(
      quarter_full
  ));
  a_clamp_with_target :
  assert property (@(posedge clk) disable iff (!rst_n) clamp_evt |-> m_target_valid);
  a_drop_no_target :
  assert property (@(posedge clk) disable iff (!rst_n) drop_evt |-> !m_target_valid && !target_open_reg);

  // cover points
  logic [47:0] cover_target_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cover_target_reg <= '0;
    end else if (m_target_valid) begin
      cover_target_reg <= m_target_tick;
    end
  end

  c_step_ahead :
  cover property (@(posedge clk) disable iff (!rst_n) tstep_stb && $signed(tstep_ticks) > 0);
  c_step_back :
  cover property (@(posedge clk) disable iff (!rst_n) tstep_stb && $signed(tstep_ticks) < 0);
  c_epoch_empty :
  cover property (@(posedge clk) disable iff (!rst_n) epoch_empty);
  c_offset_clamp :
  cover property (@(posedge clk) disable iff (!rst_n) clamp_evt);
  c_target_drop :
  cover property (@(posedge clk) disable iff (!rst_n) drop_evt);
  c_run_refused :
  cover property (@(posedge clk) disable iff (!rst_n) run_err_evt);
  c_cadence_fault :
  cover property (@(posedge clk) disable iff (!rst_n) cadence_evt);
  c_period_change :
  cover property (@(posedge clk) disable iff (!rst_n) edge_stb && shd_period_ms != act_period_ms);
  c_cut_early_edge :
  cover property (@(posedge clk) disable iff (!rst_n)
      edge_stb && !tstep_stb && due_reg && shd_period_ms < act_period_ms && $signed(
      bnd_reg - tick
  ) >= $signed(
      ThrPeriodPerMs * 48'(shd_period_ms) + ThrMargin
  ));
  c_armed_step_back :
  cover property (@(posedge clk) disable iff (!rst_n) retreat_do && due_reg);
  c_period_write_last_ms :
  cover property (@(posedge clk) disable iff (!rst_n) target_open_reg && shd_period_ms != $past(
      shd_period_ms
  ) && cover_target_reg - tick < TicksPerMs);

endmodule

bind mw_timebase mw_timebase_chk u_mw_timebase_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .smp_valid       (smp_valid),
    .tick            (tick),
    .cadence_evt     (cadence_evt),
    .running         (running),
    .run_err_evt     (run_err_evt),
    .shd_period_ms   (shd_period_ms),
    .act_period_ms   (act_period_ms),
    .epoch_stb       (epoch_stb),
    .epoch_empty     (epoch_empty),
    .edge_stb        (edge_stb),
    .m_target_valid  (m_target_valid),
    .m_target_tick   (m_target_tick),
    .clamp_evt       (clamp_evt),
    .drop_evt        (drop_evt),
    .tstep_stb       (tstep_stb),
    .tstep_ticks     (tstep_ticks),
    .init_wait_reg   (u_sched.init_wait_reg),
    .due_reg         (u_sched.due_reg),
    .recheck_reg     (u_sched.recheck_reg),
    .bnd_reg         (u_sched.bnd_reg),
    .dist_reg        (u_sched.dist_reg),
    .settle_thr_reg  (u_sched.settle_thr_reg),
    .period_ticks_reg(u_sched.period_ticks_reg),
    .settle_do       (u_sched.settle_do),
    .advance_do      (u_sched.advance_do),
    .retreat_do      (u_sched.retreat_do),
    .op_quarter_reg  (u_target.op_quarter_reg),
    .offset_reg      (u_target.offset_reg)
);
