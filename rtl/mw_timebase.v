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
    output wire        epoch_empty,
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
    output wire                   drop_evt,

    output wire                  tstep_stb,
    output wire [`MW_STEP_W-1:0] tstep_ticks
);

  localparam DIST_W = 33;
  localparam QUARTER_W = 25;

  wire                  step_now;
  wire [  `MW_PS_W-1:0] act_cable_ps;
  wire [  `MW_PS_W-1:0] act_user_ps;
  wire [ QUARTER_W-1:0] quarter;
  wire [          31:0] quarter_neg;
  wire                  forming;
  wire                  drop_done;
  wire                  form_start;
  wire [`MW_TICK_W-1:0] boundary;
  wire [    DIST_W-1:0] distance;

  assign tstep_stb   = step_now;
  assign step_evt    = step_now;
  assign tstep_ticks = shd_step;
  assign drop_evt    = drop_done;

  mw_timebase_count u_count (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_sample_valid(s_sample_valid),
      .s_sample_data (s_sample_data),
      .run_req       (run_req),
      .step_now      (step_now),
      .shd_step      (shd_step),
      .smp_valid     (smp_valid),
      .smp_data      (smp_data),
      .cadence_evt   (cadence_evt),
      .tick          (tick)
  );

  mw_timebase_sched #(
      .DIST_W   (DIST_W),
      .QUARTER_W(QUARTER_W)
  ) u_sched (
      .clk          (clk),
      .rst_n        (rst_n),
      .smp_valid    (smp_valid),
      .tick         (tick),
      .run_req      (run_req),
      .start_tick   (start_tick),
      .running      (running),
      .run_err_evt  (run_err_evt),
      .shd_period_ms(shd_period_ms),
      .shd_cable_ps (shd_cable_ps),
      .shd_user_ps  (shd_user_ps),
      .shd_width    (shd_width),
      .shd_step     (shd_step),
      .shd_step_arm (shd_step_arm),
      .edge_stb     (edge_stb),
      .step_now     (step_now),
      .act_period_ms(act_period_ms),
      .act_cable_ps (act_cable_ps),
      .act_user_ps  (act_user_ps),
      .act_width    (act_width),
      .quarter      (quarter),
      .quarter_neg  (quarter_neg),
      .epoch_stb    (epoch_stb),
      .epoch_empty  (epoch_empty),
      .epoch_count  (epoch_count),
      .disc_done    (disc_done),
      .forming      (forming),
      .drop_done    (drop_done),
      .form_start   (form_start),
      .boundary     (boundary),
      .distance     (distance)
  );

  mw_timebase_target #(
      .DIST_W   (DIST_W),
      .QUARTER_W(QUARTER_W)
  ) u_target (
      .clk           (clk),
      .rst_n         (rst_n),
      .step_now      (step_now),
      .shd_step      (shd_step),
      .disc_done     (disc_done),
      .disc_bias     (disc_bias),
      .disc_rate     (disc_rate),
      .disc_holdover (disc_holdover),
      .act_period_ms (act_period_ms),
      .act_cable_ps  (act_cable_ps),
      .act_user_ps   (act_user_ps),
      .quarter       (quarter),
      .quarter_neg   (quarter_neg),
      .form_start    (form_start),
      .boundary      (boundary),
      .distance      (distance),
      .forming       (forming),
      .drop_done     (drop_done),
      .m_target_valid(m_target_valid),
      .m_target_tick (m_target_tick),
      .m_target_frac (m_target_frac),
      .clamp_evt     (clamp_evt)
  );

endmodule
