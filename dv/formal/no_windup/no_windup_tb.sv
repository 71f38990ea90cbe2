`include "mw_defs.vh"

module no_windup_tb (
    input wire clk,
    input wire rst_n,

    input wire                       edge_stb,
    input wire                       tstep_stb,
    input wire [     `MW_STEP_W-1:0] tstep_ticks,
    input wire [`MW_PERIOD_MS_W-1:0] act_period_ms,
    input wire                       sol_done,
    input wire                       sol_valid,
    input wire [     `MW_BIAS_W-1:0] sol_bias,
    input wire [     `MW_BIAS_W-1:0] sol_toffs,
    input wire [    `MW_STEER_W-1:0] shd_steer,
    input wire [     `MW_GAIN_W-1:0] shd_kp,
    input wire [     `MW_GAIN_W-1:0] shd_ki,
    input wire [    `MW_SHIFT_W-1:0] shd_avg_shift,
    input wire [    `MW_SHIFT_W-1:0] shd_rate_shift,
    input wire [    `MW_SHIFT_W-1:0] shd_drift_shift,
    input wire [     `MW_BIAS_W-1:0] shd_preset,
    input wire                       shd_preset_arm,
    input wire [      `MW_DAC_W-1:0] cfg_dac_center,
    input wire [      `MW_DAC_W-1:0] cfg_dac_min,
    input wire [      `MW_DAC_W-1:0] cfg_dac_max,
    input wire [     `MW_GAIN_W-1:0] cfg_aid_gain,
    input wire [      `MW_DAC_W-1:0] cfg_aid_ref,
    input wire [   `MW_HOLD_N_W-1:0] cfg_hold_n,
    input wire                       spi_frame_start,
    input wire [      `MW_DAC_W-1:0] spi_frame_word,
    input wire                       spi_frame_done
);

  localparam [63:0] INTEG_MAX = {12'd0, 20'hfffff, 32'd0};
  localparam [63:0] INTEG_MIN = ~INTEG_MAX + 64'd1;
  localparam [63:0] DRIFT_MAX = {12'd0, {52{1'b1}}};
  localparam [63:0] DRIFT_MIN = ~DRIFT_MAX + 64'd1;

  wire [`MW_BIAS_W-1:0] stat_integ;
  wire [`MW_RATE_W-1:0] stat_drift;

  mw_discipline dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .edge_stb       (edge_stb),
      .tstep_stb      (tstep_stb),
      .tstep_ticks    (tstep_ticks),
      .act_period_ms  (act_period_ms),
      .sol_done       (sol_done),
      .sol_valid      (sol_valid),
      .sol_bias       (sol_bias),
      .sol_toffs      (sol_toffs),
      .shd_steer      (shd_steer),
      .shd_kp         (shd_kp),
      .shd_ki         (shd_ki),
      .shd_avg_shift  (shd_avg_shift),
      .shd_rate_shift (shd_rate_shift),
      .shd_drift_shift(shd_drift_shift),
      .shd_preset     (shd_preset),
      .shd_preset_arm (shd_preset_arm),
      .preset_evt     (),
      .cfg_dac_center (cfg_dac_center),
      .cfg_dac_min    (cfg_dac_min),
      .cfg_dac_max    (cfg_dac_max),
      .cfg_aid_gain   (cfg_aid_gain),
      .cfg_aid_ref    (cfg_aid_ref),
      .cfg_hold_n     (cfg_hold_n),
      .m_dac_valid    (),
      .m_dac_word     (),
      .spi_frame_start(spi_frame_start),
      .spi_frame_word (spi_frame_word),
      .spi_frame_done (spi_frame_done),
      .aid_valid      (),
      .carr_aid       (),
      .code_aid       (),
      .code_aid_rem   (),
      .disc_done      (),
      .disc_bias      (),
      .disc_rate      (),
      .holdover       (),
      .stat_integ     (stat_integ),
      .stat_drift     (stat_drift),
      .stat_bavg      (),
      .stat_dac_word  (),
      .sat_hi         (),
      .sat_lo         (),
      .sat_evt        (),
      .holdover_evt   ()
  );

  // start from reset, then any input in any clock
  reg init_reg = 1'b1;

  always @(posedge clk) begin
    init_reg <= 1'b0;
  end

  always @(*) begin
    if (init_reg) begin
      assume (!rst_n);
    end
  end

  // integrator and drift inside their bounds
  always @(posedge clk) begin
    if (!init_reg) begin
      assert ($signed(stat_integ) <= $signed(INTEG_MAX));
      assert ($signed(stat_integ) >= $signed(INTEG_MIN));
      assert ($signed(dut.u_ref.iref_reg) <= $signed(INTEG_MAX));
      assert ($signed(dut.u_ref.iref_reg) >= $signed(INTEG_MIN));
      assert ($signed(dut.integ_new) <= $signed(INTEG_MAX));
      assert ($signed(dut.integ_new) >= $signed(INTEG_MIN));
      assert ($signed(stat_drift) <= $signed(DRIFT_MAX));
      assert ($signed(stat_drift) >= $signed(DRIFT_MIN));
    end
  end

endmodule
