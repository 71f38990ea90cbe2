`include "mw_defs.vh"

module mw_discipline_chk (
    input logic clk,
    input logic rst_n,

    input logic                     sol_done,
    input logic                     disc_done,
    input logic                     m_dac_valid,
    input logic [    `MW_DAC_W-1:0] m_dac_word,
    input logic [    `MW_DAC_W-1:0] cfg_dac_min,
    input logic [    `MW_DAC_W-1:0] cfg_dac_max,
    input logic                     spi_frame_done,
    input logic                     aid_valid,
    input logic [`MW_AID_REM_W-1:0] code_aid_rem,
    input logic                     holdover,
    input logic                     holdover_evt,
    input logic                     sat_hi,
    input logic                     sat_lo,
    input logic                     sat_evt,

    input logic [`MW_BIAS_W-1:0] integ_reg,
    input logic [`MW_BIAS_W-1:0] integ_new_reg,
    input logic [`MW_BIAS_W-1:0] iref_reg,
    input logic [`MW_RATE_W-1:0] drift_reg,
    input logic [   `MW_DAC_W:0] lim_hi_reg,
    input logic [   `MW_DAC_W:0] lim_lo_reg,
    input logic                  idle,
    input logic                  book,
    input logic                  clamp,
    input logic                  integ_write,
    input logic                  aid_idle,

    input logic tstep_stb,
    input logic gain_write,
    input logic hold,
    input logic hold_new,
    input logic measure
);

  localparam logic [63:0] IntegMax = {12'd0, 20'hfffff, 32'd0};
  localparam logic [63:0] IntegMin = ~IntegMax + 64'd1;
  localparam logic [63:0] DriftMax = {12'd0, {52{1'b1}}};
  localparam logic [63:0] DriftMin = ~DriftMax + 64'd1;
  localparam int MaxLatency = 1000;

  logic [10:0] age_reg;
  logic [63:0] lim_hi_full;
  logic [63:0] lim_lo_full;

  assign lim_hi_full = {{11{lim_hi_reg[`MW_DAC_W]}}, lim_hi_reg, 32'd0};
  assign lim_lo_full = {{11{lim_lo_reg[`MW_DAC_W]}}, lim_lo_reg, 32'd0};

  // clocks since the epoch processing began
  always_ff @(posedge clk) begin
    if (!rst_n || idle) begin
      age_reg <= '0;
    end else begin
      age_reg <= age_reg + 11'd1;
    end
  end

  // reset
  a_disc_reset :
  assert property (@(posedge clk) !rst_n |=> !disc_done && !m_dac_valid);

  // no windup, also proved by the no_windup formal harness
  a_integ_bound :
  assert property (@(posedge clk) disable iff (!rst_n) $signed(
      integ_reg
  ) <= $signed(
      IntegMax
  ) && $signed(
      integ_reg
  ) >= $signed(
      IntegMin
  ));
  a_integ_new_bound :
  assert property (@(posedge clk) disable iff (!rst_n) $signed(
      integ_new_reg
  ) <= $signed(
      IntegMax
  ) && $signed(
      integ_new_reg
  ) >= $signed(
      IntegMin
  ));
  a_iref_bound :
  assert property (@(posedge clk) disable iff (!rst_n) $signed(
      iref_reg
  ) <= $signed(
      IntegMax
  ) && $signed(
      iref_reg
  ) >= $signed(
      IntegMin
  ));
  a_drift_bound :
  assert property (@(posedge clk) disable iff (!rst_n) $signed(
      drift_reg
  ) <= $signed(
      DriftMax
  ) && $signed(
      drift_reg
  ) >= $signed(
      DriftMin
  ));

  // every integrator write lands inside the limits of its clock
  a_integ_write_in_limits :
  assert property (@(posedge clk) disable iff (!rst_n) integ_write && $signed(
      lim_lo_reg
  ) <= $signed(
      lim_hi_reg
  ) |=> $signed(
      integ_reg
  ) <= $signed(
      $past(lim_hi_full)
  ) && $signed(
      integ_reg
  ) >= $signed(
      $past(lim_lo_full)
  ));

  // one processing per epoch, finished in time
  a_sol_done_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) sol_done |-> idle);
  a_disc_done_after_book :
  assert property (@(posedge clk) disable iff (!rst_n) disc_done |-> $past(book));
  a_disc_latency :
  assert property (@(posedge clk) disable iff (!rst_n) age_reg < MaxLatency);
  a_dac_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) m_dac_valid |-> disc_done);

  // dac word inside the limits it was clamped to
  a_dac_in_limits :
  assert property (@(posedge clk) disable iff (!rst_n)
      clamp && cfg_dac_min <= cfg_dac_max |=> 
      m_dac_word >= $past(
      cfg_dac_min
  ) && m_dac_word <= $past(
      cfg_dac_max
  ));
  a_sat_flags :
  assert property (@(posedge clk) disable iff (!rst_n) !(sat_hi && sat_lo));
  a_sat_evt_flag :
  assert property (@(posedge clk) disable iff (!rst_n) sat_evt |-> sat_hi || sat_lo);
  a_holdover_evt :
  assert property (@(posedge clk) disable iff (!rst_n) holdover_evt |-> holdover && disc_done);

  // aid words
  a_aid_with_frame :
  assert property (@(posedge clk) disable iff (!rst_n) aid_valid == spi_frame_done);
  a_aid_ready :
  assert property (@(posedge clk) disable iff (!rst_n) spi_frame_done |-> aid_idle);
  a_aid_rem_range :
  assert property (@(posedge clk) disable iff (!rst_n) code_aid_rem < `MW_AID_DIV);

  // cover points
  c_holdover_auto :
  cover property (@(posedge clk) disable iff (!rst_n) holdover_evt);
  c_holdover_entry :
  cover property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && holdover && !$past(holdover));
  c_holdover_exit :
  cover property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && !holdover && $past(holdover));
  c_clamp_high :
  cover property (@(posedge clk) disable iff (!rst_n) m_dac_valid && sat_hi);
  c_clamp_low :
  cover property (@(posedge clk) disable iff (!rst_n) m_dac_valid && sat_lo);
  c_gain_transition :
  cover property (@(posedge clk) disable iff (!rst_n) gain_write && !(hold_new && !hold));
  c_measure_only :
  cover property (@(posedge clk) disable iff (!rst_n) disc_done && measure);
  c_step_in_processing :
  cover property (@(posedge clk) disable iff (!rst_n) tstep_stb && !idle);

endmodule

bind mw_discipline mw_discipline_chk u_mw_discipline_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .sol_done      (sol_done),
    .disc_done     (disc_done),
    .m_dac_valid   (m_dac_valid),
    .m_dac_word    (m_dac_word),
    .cfg_dac_min   (cfg_dac_min),
    .cfg_dac_max   (cfg_dac_max),
    .spi_frame_done(spi_frame_done),
    .aid_valid     (aid_valid),
    .code_aid_rem  (code_aid_rem),
    .holdover      (holdover),
    .holdover_evt  (holdover_evt),
    .sat_hi        (sat_hi),
    .sat_lo        (sat_lo),
    .sat_evt       (sat_evt),
    .integ_reg     (integ_reg),
    .integ_new_reg (integ_new),
    .iref_reg      (u_ref.iref_reg),
    .drift_reg     (drift_reg),
    .lim_hi_reg    (u_limits.lim_hi_reg),
    .lim_lo_reg    (u_limits.lim_lo_reg),
    .idle          (pc_reg == PC_IDLE),
    .book          (book_ready),
    .clamp         (loop_clamp),
    .integ_write   (trans_write || (pc_reg == PC_PRESET && preset_armed)),
    .aid_idle      (u_aid.state_reg == 4'd0),

    .tstep_stb (tstep_stb),
    .gain_write(trans_write),
    .hold      (hold_reg),
    .hold_new  (hold_new_reg),
    .measure   (measure_reg)
);
