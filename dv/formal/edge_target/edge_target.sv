`include "mw_defs.vh"

module edge_target (
    input logic clk,
    input logic rst_n,

    input logic       s_sample_valid,
    input logic [1:0] s_sample_data,

    input logic                  run_req,
    input logic [`MW_TICK_W-1:0] start_tick,

    input logic [`MW_PERIOD_MS_W-1:0] shd_period_ms,
    input logic [       `MW_PS_W-1:0] shd_cable_ps,
    input logic [       `MW_PS_W-1:0] shd_user_ps,
    input logic [    `MW_WIDTH_W-1:0] shd_width,
    input logic [     `MW_STEP_W-1:0] shd_step,
    input logic                       shd_step_arm,

    input logic                  disc_done,
    input logic [`MW_BIAS_W-1:0] disc_bias,
    input logic [`MW_RATE_W-1:0] disc_rate,
    input logic                  disc_holdover
);

  logic                       started_reg = 1'b0;

  logic                       smp_valid;
  logic [                1:0] smp_data;
  logic [     `MW_TICK_W-1:0] tick;
  logic                       cadence_evt;
  logic                       running;
  logic                       run_err_evt;
  logic                       step_evt;
  logic [`MW_PERIOD_MS_W-1:0] act_period_ms;
  logic [    `MW_WIDTH_W-1:0] act_width;
  logic                       epoch_stb;
  logic                       epoch_empty;
  logic [               31:0] epoch_count;
  logic                       edge_stb;
  logic                       target_valid;
  logic [     `MW_TICK_W-1:0] target_tick;
  logic [    `MW_TFRAC_W-1:0] target_frac;
  logic                       clamp_evt;
  logic                       drop_evt;
  logic                       tstep_stb;
  logic [     `MW_STEP_W-1:0] tstep_ticks;

  logic                       pps;
  logic                       corr_evt;
  logic [  `MW_CORR_PS_W-1:0] corr_ps;
  logic [     `MW_TICK_W-1:0] edge_tick;
  logic                       late_evt;
  logic [               31:0] pps_count;

  mw_timebase u_timebase (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_sample_valid(s_sample_valid),
      .s_sample_data (s_sample_data),
      .smp_valid     (smp_valid),
      .smp_data      (smp_data),
      .tick          (tick),
      .cadence_evt   (cadence_evt),
      .run_req       (run_req),
      .start_tick    (start_tick),
      .running       (running),
      .run_err_evt   (run_err_evt),
      .shd_period_ms (shd_period_ms),
      .shd_cable_ps  (shd_cable_ps),
      .shd_user_ps   (shd_user_ps),
      .shd_width     (shd_width),
      .shd_step      (shd_step),
      .shd_step_arm  (shd_step_arm),
      .step_evt      (step_evt),
      .act_period_ms (act_period_ms),
      .act_width     (act_width),
      .epoch_stb     (epoch_stb),
      .epoch_empty   (epoch_empty),
      .epoch_count   (epoch_count),
      .disc_done     (disc_done),
      .disc_bias     (disc_bias),
      .disc_rate     (disc_rate),
      .disc_holdover (disc_holdover),
      .edge_stb      (edge_stb),
      .m_target_valid(target_valid),
      .m_target_tick (target_tick),
      .m_target_frac (target_frac),
      .clamp_evt     (clamp_evt),
      .drop_evt      (drop_evt),
      .tstep_stb     (tstep_stb),
      .tstep_ticks   (tstep_ticks)
  );

  mw_pps u_pps (
      .clk           (clk),
      .rst_n         (rst_n),
      .tick          (tick),
      .s_target_valid(target_valid),
      .s_target_tick (target_tick),
      .s_target_frac (target_frac),
      .act_width     (act_width),
      .act_period_ms (act_period_ms),
      .pps           (pps),
      .edge_stb      (edge_stb),
      .corr_evt      (corr_evt),
      .corr_ps       (corr_ps),
      .edge_tick     (edge_tick),
      .late_evt      (late_evt),
      .pps_count     (pps_count)
  );

  always_ff @(posedge clk) begin
    started_reg <= 1'b1;
  end

  always_comb begin
    if (!started_reg) assume (!rst_n);
  end

  // the target as the time base sends it; the pps must be idle to take it
  logic        taken;
  logic [95:0] taken_reg;
  logic [47:0] corr;
  logic [95:0] edge_plus_corr;

  assign taken = target_valid;
  assign corr = u_pps.target_frac_reg;
  assign edge_plus_corr = {edge_tick, 48'd0} + {{48{corr[47]}}, corr};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_reg <= '0;
    end else if (taken) begin
      taken_reg <= {target_tick, target_frac};
    end
  end

  always_ff @(posedge clk) begin
    if (started_reg && rst_n) begin
      if (corr_evt) assert (edge_plus_corr == taken_reg);
      if (target_valid) assert (!u_pps.busy_reg && !u_pps.armed_reg);
    end
  end

  // inductive strengthening: the edge follows the held target
  logic [47:0] held_tick;
  logic        round_up;

  assign held_tick = u_pps.target_tick_reg;
  assign round_up  = u_pps.target_frac_reg[47];

  always_ff @(posedge clk) begin
    if (started_reg && rst_n) begin
      assert ({held_tick, u_pps.target_frac_reg} == taken_reg);
      assert (!(u_pps.busy_reg && u_pps.armed_reg));
      if (u_pps.busy_reg) assert (u_pps.count_reg >= 7'd1 && u_pps.count_reg <= 7'd63);
      if (u_pps.busy_reg && u_pps.count_reg >= 7'd2)
        assert (u_pps.edge_reg == held_tick + {47'd0, round_up});
      if (corr_evt) assert (!u_pps.busy_reg && edge_tick == held_tick + {47'd0, round_up});

      // the time base forms a target only while the pps is idle
      if (!u_timebase.u_sched.running_reg)
        assert (!u_timebase.u_target.forming_reg && !u_timebase.u_sched.edge_seen_reg);
      if (!u_timebase.u_sched.running_reg)
        assert (!u_pps.busy_reg && !u_pps.armed_reg && !u_pps.edge_stb_reg);
      if (u_timebase.u_target.forming_reg)
        assert (!u_pps.busy_reg && !u_pps.armed_reg && !u_pps.edge_stb_reg);
      if (u_timebase.u_sched.edge_seen_reg)
        assert (!u_pps.busy_reg && !u_pps.armed_reg && !u_pps.edge_stb_reg);
      if (u_timebase.u_sched.running_reg)
        assert (!u_timebase.u_sched.chk1_reg && !u_timebase.u_sched.chk2_reg);
      assert (!(u_timebase.u_sched.chk1_reg && u_timebase.u_sched.chk2_reg));
      if (u_pps.edge_stb_reg) assert (!u_pps.busy_reg && !u_pps.armed_reg);
      if (u_pps.corr_evt_reg) assert (u_pps.armed_reg);
      if (u_timebase.u_target.forming_reg) assert (!u_timebase.u_sched.edge_seen_reg);
      if (u_timebase.u_target.target_valid_reg) assert (u_timebase.u_target.forming_reg);
      if (u_timebase.u_target.forming_reg && u_timebase.u_target.form_count_reg != 8'd128)
        assert (!u_timebase.u_target.target_valid_reg);
      if (u_timebase.u_target.forming_reg)
        assert (u_timebase.u_target.form_count_reg >= 8'd1 && u_timebase.u_target.form_count_reg <= 8'd128);
      if (u_timebase.u_target.drop_reg)
        assert (u_timebase.u_target.forming_reg && u_timebase.u_target.form_count_reg == 8'd128);
    end
  end

endmodule
