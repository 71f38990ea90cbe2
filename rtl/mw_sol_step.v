`include "mw_defs.vh"

module mw_sol_step (
    input wire clk,
    input wire rst_n,

    input wire                  tstep_stb,
    input wire [`MW_STEP_W-1:0] tstep_ticks,

    input wire start,
    input wire solving,
    input wire final_step,
    input wire keep,

    input wire [`MW_STEP_W-1:0] raw_hi,
    input wire [`MW_STEP_W-1:0] bias_hi,
    input wire [`MW_STEP_W-1:0] prev_raw_hi,
    input wire [`MW_STEP_W-1:0] val_hi,

    output wire                  step_pending,
    output wire [`MW_STEP_W-1:0] win,
    output wire                  fix_ok,
    output wire [`MW_STEP_W-1:0] raw_fix,
    output wire [`MW_STEP_W-1:0] bias_fix,
    output wire [`MW_STEP_W-1:0] praw_hi,
    output wire [`MW_STEP_W-1:0] val_fix
);

  reg                   step_d1_reg;
  reg  [`MW_STEP_W-1:0] step_d1_ticks_reg;
  reg  [`MW_STEP_W-1:0] prev_corr_reg;
  reg  [`MW_STEP_W-1:0] snap_reg;
  reg  [`MW_STEP_W-1:0] win_reg;
  reg  [`MW_STEP_W-1:0] raw_fix_reg;
  reg  [`MW_STEP_W-1:0] bias_fix_reg;
  reg                   fix_ok_reg;

  // kept values follow every step, the epoch solved sums its own
  wire [`MW_STEP_W-1:0] corr_step = prev_corr_reg + step_d1_ticks_reg;
  wire [`MW_STEP_W-1:0] win_step = win_reg + step_d1_ticks_reg;

  // output biases corrected ahead of the final step
  wire [`MW_STEP_W-1:0] raw_win = raw_hi + win_reg;
  wire [`MW_STEP_W-1:0] bias_win = bias_hi + win_reg;

  // kept values read by the epoch, corrected by the steps before it
  assign praw_hi = prev_raw_hi + snap_reg;
  assign val_fix = val_hi + snap_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      step_d1_reg       <= 1'b0;
      step_d1_ticks_reg <= {`MW_STEP_W{1'b0}};
      prev_corr_reg     <= {`MW_STEP_W{1'b0}};
      snap_reg          <= {`MW_STEP_W{1'b0}};
      win_reg           <= {`MW_STEP_W{1'b0}};
      raw_fix_reg       <= {`MW_STEP_W{1'b0}};
      bias_fix_reg      <= {`MW_STEP_W{1'b0}};
      fix_ok_reg        <= 1'b0;
    end else begin
      step_d1_reg       <= tstep_stb;
      step_d1_ticks_reg <= tstep_ticks;

      if (start) begin
        snap_reg <= prev_corr_reg;
        win_reg  <= step_d1_reg ? step_d1_ticks_reg : {`MW_STEP_W{1'b0}};
      end else if (step_d1_reg && solving) begin
        win_reg <= win_step;
      end

      if (keep) begin
        prev_corr_reg <= win_reg;
      end else if (step_d1_reg) begin
        prev_corr_reg <= corr_step;
      end

      // valid once the window has held for a clock of the final step
      raw_fix_reg  <= raw_win;
      bias_fix_reg <= bias_win;
      fix_ok_reg   <= final_step && !step_d1_reg;
    end
  end

  assign step_pending = step_d1_reg;
  assign win          = win_reg;
  assign fix_ok       = fix_ok_reg;
  assign raw_fix      = raw_fix_reg;
  assign bias_fix     = bias_fix_reg;

endmodule
