`include "mw_defs.vh"

module mw_loop_lock_chk (
    input logic                         clk,
    input logic [      `MW_LSTEP_W-1:0] step,
    input logic                         prev_valid,
    input logic                         within_quarter,
    input logic [      `MW_LMODE_W-1:0] mode_start_reg,
    input logic [      `MW_LMODE_W-1:0] mode_reg,
    input logic [                  7:0] lcount_reg,
    input logic [`MW_FLL_OUTSIDE_W-1:0] outside_reg,
    input logic                         lock_lost_reg,
    input logic                         to_wide
);

  localparam logic [`MW_FLL_OUTSIDE_W-1:0] OutsideLast = `MW_FLL_OUTSIDE_N - 1;

  // values of the clock before
  logic [`MW_FLL_OUTSIDE_W-1:0] outside_last_reg;
  logic [      `MW_LMODE_W-1:0] mode_last_reg;
  logic                         from_lock_reg;
  always_ff @(posedge clk) begin
    outside_last_reg <= outside_reg;
    mode_last_reg    <= mode_reg;
    from_lock_reg    <= mode_start_reg == `MW_LMODE_LOCKED;
  end

  logic not_wide;
  logic reading;
  logic outside;
  logic counting;
  logic returning;
  assign not_wide  = mode_start_reg != `MW_LMODE_WIDE && mode_reg != `MW_LMODE_WIDE;
  assign reading   = step == `MW_LSTEP_GAIN_F2 && prev_valid && not_wide;
  assign outside   = reading && !within_quarter;
  assign counting  = outside && outside_reg != OutsideLast;
  assign returning = outside && outside_reg == OutsideLast;

  // readings beyond a quarter cycle in a row, counted across the narrow, trial and locked modes
  a_outside_count :
  assert property (@(posedge clk) counting |=>
      outside_reg == outside_last_reg + 1'b1 && mode_reg == mode_last_reg);
  a_outside_clear :
  assert property (@(posedge clk) reading && within_quarter |=>
      outside_reg == '0 && mode_reg == mode_last_reg);
  a_outside_no_reading :
  assert property (@(posedge clk) step == `MW_LSTEP_GAIN_F2 && !prev_valid && not_wide |=>
      outside_reg == outside_last_reg);

  // the eighth returns the channel to the wide mode, with an event only from phase lock
  a_outside_return :
  assert property (@(posedge clk) returning |=>
      mode_reg == `MW_LMODE_WIDE && lcount_reg == '0 && outside_reg == '0
      && lock_lost_reg == from_lock_reg);

  // after the mode rules of a dump
  a_wide_count_clear :
  assert property (@(posedge clk)
      step == `MW_LSTEP_A_SAT && mode_reg == `MW_LMODE_WIDE |-> outside_reg == '0);
  a_lost_from_lock :
  assert property (@(posedge clk) step == `MW_LSTEP_A_SAT && lock_lost_reg |->
      mode_start_reg == `MW_LMODE_LOCKED && mode_reg == `MW_LMODE_WIDE && to_wide);

  // cover points
  c_return_from_narrow :
  cover property (@(posedge clk) returning && mode_start_reg == `MW_LMODE_NARROW);
  c_return_from_trial :
  cover property (@(posedge clk) returning && mode_start_reg == `MW_LMODE_TRIAL);
  c_return_from_lock :
  cover property (@(posedge clk) returning && mode_start_reg == `MW_LMODE_LOCKED);
  c_count_kept_at_gap :
  cover property (@(posedge clk) step == `MW_LSTEP_GAIN_F2 && !prev_valid && not_wide
      && outside_reg != '0);

endmodule

bind mw_loop_lock mw_loop_lock_chk u_mw_loop_lock_chk (
    .clk           (clk),
    .step          (step),
    .prev_valid    (prev_valid),
    .within_quarter(within_quarter),
    .mode_start_reg(mode_start_reg),
    .mode_reg      (mode_reg),
    .lcount_reg    (lcount_reg),
    .outside_reg   (outside_reg),
    .lock_lost_reg (lock_lost_reg),
    .to_wide       (to_wide)
);
