`include "mw_defs.vh"

module mw_loop_filter_chk (
    input logic                   clk,
    input logic [`MW_LSTEP_W-1:0] step,
    input logic                   hand_off,
    input logic                   to_wide,
    input logic [`MW_LMODE_W-1:0] mode_start,

    input logic signed [47:0] a_reg,
    input logic signed [47:0] f_reg,
    input logic signed [47:0] p_k2_reg,
    input logic signed [47:0] p_k3_reg,
    input logic signed [47:0] p_f1_reg,
    input logic signed [47:0] p_f2_reg,
    input logic signed [55:0] sum_reg
);

  localparam logic signed [63:0] FiltMax = 64'sh0000_7FFF_FFFF_FFFF;
  localparam logic signed [63:0] FiltMin = -64'sh0000_8000_0000_0000;

  function automatic logic signed [63:0] widen(input logic signed [47:0] value);
    return {{16{value[47]}}, value};
  endfunction

  function automatic logic signed [47:0] sat48(input logic signed [63:0] value);
    logic signed [63:0] clamped;
    clamped = value > FiltMax ? FiltMax : (value < FiltMin ? FiltMin : value);
    return clamped[47:0];
  endfunction

  // exact sums of each integrator and its addends
  logic signed [63:0] a_exact;
  logic signed [63:0] f_exact;
  assign a_exact = widen(a_reg) + widen(p_k3_reg) + widen(p_f2_reg);
  assign f_exact = widen(f_reg) + widen(p_k2_reg) + widen(p_f1_reg) + widen(a_reg);

  // integrators saturate at +-2^47 and never wrap, and the rate restarts at a mode change
  a_pll_rate_integrator :
  assert property (@(posedge clk) step == `MW_LSTEP_A_SAT |=> a_reg == $past(
      (hand_off || to_wide) ? 48'sd0 : sat48(a_exact)
  ));
  a_trial_second_order :
  assert property (@(posedge clk) step == `MW_LSTEP_A_SAT && mode_start == `MW_LMODE_TRIAL |->
      p_k3_reg == 48'sd0);
  a_frequency_integrator :
  assert property (@(posedge clk) step == `MW_LSTEP_F_SAT |=> f_reg == $past(sat48(f_exact)));

  // the DLL step fits its 21 bits, so the code word never takes a wrapped step
  a_dll_step_fits :
  assert property (@(posedge clk) step == `MW_LSTEP_DLL_SPLIT |-> sum_reg[55:44] == {12{sum_reg[44]}});

endmodule

bind mw_loop_filter mw_loop_filter_chk u_mw_loop_filter_chk (
    .clk       (clk),
    .step      (step),
    .hand_off  (hand_off),
    .to_wide   (to_wide),
    .mode_start(mode_start),
    .a_reg     (a_reg),
    .f_reg     (f_reg),
    .p_k2_reg  (p_k2_reg),
    .p_k3_reg  (p_k3_reg),
    .p_f1_reg  (p_f1_reg),
    .p_f2_reg  (p_f2_reg),
    .sum_reg   (sum_reg)
);
