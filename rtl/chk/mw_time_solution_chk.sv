`include "mw_defs.vh"

module mw_time_solution_chk (
    input logic clk,
    input logic rst_n,

    input logic                  latch_done,
    input logic [  `MW_CH_W-1:0] m_meas_sel,
    input logic                  sol_done,
    input logic                  sol_valid,
    input logic [`MW_BIAS_W-1:0] sol_toffs,
    input logic [   `MW_NCH-1:0] sol_used,
    input logic [  `MW_CH_W-1:0] sol_count,

    input logic               idle,
    input logic               final_valid,
    input logic               any_valid_reg,
    input logic               single_reg,
    input logic [`MW_NCH-1:0] meas_reg,
    input logic [`MW_NCH-1:0] elig_reg,
    input logic [`MW_NCH-1:0] used_reg,

    input logic tstep_stb,
    input logic [`MW_NCH-1:0] rejected,
    input logic [`MW_NCH-1:0] gen_wrap
);

  localparam int MaxLatency = 2000;

  logic [11:0] age_reg;

  // clocks since the solve began
  always_ff @(posedge clk) begin
    if (!rst_n || idle) begin
      age_reg <= '0;
    end else begin
      age_reg <= age_reg + 12'd1;
    end
  end

  // reset
  a_sol_reset :
  assert property (@(posedge clk) !rst_n |=> !sol_done && !sol_valid);

  // one solve per epoch, finished in time
  a_latch_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) latch_done |-> idle);
  a_sol_latency :
  assert property (@(posedge clk) disable iff (!rst_n) age_reg < MaxLatency);
  a_sol_done_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) sol_done |=> !sol_done);
  a_meas_sel_range :
  assert property (@(posedge clk) disable iff (!rst_n) m_meas_sel < `MW_NCH);

  // used set
  a_used_count :
  assert property (@(posedge clk) disable iff (!rst_n) sol_done |-> sol_count == $countones(
      sol_used
  ) && sol_valid == (sol_count != 0));
  a_used_eligible :
  assert property (@(posedge clk) disable iff (!rst_n)
      idle |-> (used_reg & ~elig_reg) == '0 && (elig_reg & ~meas_reg) == '0);
  a_single_one :
  assert property (@(posedge clk) disable iff (!rst_n) sol_done && single_reg |-> $countones(
      sol_used
  ) <= 1);

  // no earlier raw bias: the whole initial error shows in the output
  a_first_offset_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      final_valid && !any_valid_reg |=> sol_toffs == '0);

  // cover points
  c_solve_all_channels :
  cover property (@(posedge clk) disable iff (!rst_n) sol_done && sol_count == `MW_NCH);
  c_outlier_rejected :
  cover property (@(posedge clk) disable iff (!rst_n) sol_done && |rejected && sol_valid);
  c_no_solution :
  cover property (@(posedge clk) disable iff (!rst_n) sol_done && !sol_valid);
  c_single_solve :
  cover property (@(posedge clk) disable iff (!rst_n) sol_done && single_reg && sol_valid);
  c_single_set_change :
  cover property (@(posedge clk) disable iff (!rst_n) sol_done && single_reg && sol_toffs != '0);
  c_set_change_offset :
  cover property (@(posedge clk) disable iff (!rst_n) sol_done && sol_toffs != '0);
  c_step_in_solve :
  cover property (@(posedge clk) disable iff (!rst_n) tstep_stb && !idle);
  c_gen_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) |gen_wrap);

endmodule

bind mw_time_solution mw_time_solution_chk u_mw_time_solution_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .latch_done   (latch_done),
    .m_meas_sel   (m_meas_sel),
    .sol_done     (sol_done),
    .sol_valid    (sol_valid),
    .sol_toffs    (sol_toffs),
    .sol_used     (sol_used),
    .sol_count    (sol_count),
    .idle         (pc_reg == PC_IDLE),
    .final_valid  (final_now && (used_reg != '0)),
    .any_valid_reg(any_valid_reg),
    .single_reg   (solve_single_reg),
    .meas_reg     (meas_reg),
    .elig_reg     (elig_reg),
    .used_reg     (used_reg),

    .tstep_stb(tstep_stb),
    .rejected (rej_reg),
    .gen_wrap (gen_wrap)
);
