`include "mw_defs.vh"

module mw_loop_lock #(
    parameter STATE_W   = 62,
    parameter OUTSIDE_W = `MW_FLL_OUTSIDE_W
) (
    input wire clk,

    input wire [`MW_LSTEP_W-1:0] step,
    input wire                   start,
    input wire                   seed,
    input wire                   prev_valid,

    input  wire [  STATE_W-1:0] state_in,
    output wire [  STATE_W-1:0] state_out,
    input  wire [OUTSIDE_W-1:0] outside_in,
    output wire [OUTSIDE_W-1:0] outside_out,

    input wire [3:0] lock_alpha,
    input wire [7:0] lock_n_lock,
    input wire [7:0] lock_n_loss,

    input wire signed [`MW_ACC_W-1:0] dump_ip,
    input wire signed [`MW_ACC_W-1:0] dump_qp,
    input wire        [         25:0] product,
    input wire signed [         20:0] ef,

    output wire [`MW_LMODE_W-1:0] mode_start,
    output wire                   locked_start,
    output wire [           17:0] lq_upper,
    output wire                   locked,
    output wire                   fll,
    output wire                   hand_off,
    output wire                   to_wide,
    output wire                   lock_lost
);

  localparam ACC_W = `MW_ACC_W;
  localparam LOCKF_W = 26;
  localparam COUNT_W = 8;
  localparam MODE_W = `MW_LMODE_W;
  localparam FIELDS_W = 2 * LOCKF_W + COUNT_W + MODE_W;

  generate
    if (STATE_W != FIELDS_W) begin : g_state_width
      // a state width that does not match the fields stops elaboration on purpose
      mw_loop_lock_state_width_mismatch u_mismatch ();
    end
  endgenerate

  // stored state as read
  wire [LOCKF_W-1:0] in_li;
  wire [LOCKF_W-1:0] in_lq;
  wire [COUNT_W-1:0] in_lcount;
  wire [ MODE_W-1:0] in_mode;

  assign {in_li, in_lq, in_lcount, in_mode} = state_in;

  // filtered prompt magnitudes, the count and the mode
  reg [LOCKF_W-1:0] li_reg;
  reg [LOCKF_W-1:0] lq_reg;
  reg [COUNT_W-1:0] lcount_reg;
  reg [MODE_W-1:0] mode_reg;
  reg [MODE_W-1:0] mode_start_reg;
  reg [OUTSIDE_W-1:0] outside_reg;
  reg hand_off_reg;
  reg lock_lost_reg;

  // filter steps of this dump
  reg [ACC_W-1:0] abs_i_reg;
  reg [ACC_W-1:0] abs_q_reg;
  reg signed [LOCKF_W:0] li_delta_reg;
  reg signed [LOCKF_W:0] lq_delta_reg;
  reg [LOCKF_W-1:0] li_step_reg;
  reg [LOCKF_W-1:0] lq_step_reg;
  reg pass_reg;

  wire signed [LOCKF_W:0] li_step = li_delta_reg >>> lock_alpha;
  wire signed [LOCKF_W:0] lq_step = lq_delta_reg >>> lock_alpha;
  wire [COUNT_W:0] lcount_inc = {1'b0, lcount_reg} + 1'b1;
  wire [OUTSIDE_W:0] outside_inc = {1'b0, outside_reg} + 1'b1;
  wire [COUNT_W:0] hand_off_count = {3'd0, lock_n_lock[COUNT_W-1:2]};
  wire [25:0] li_scaled = {4'd0, li_reg[LOCKF_W-1:8], 4'd0};
  wire settled = (ef > -`MW_FLL_SETTLE_LIMIT) && (ef < `MW_FLL_SETTLE_LIMIT);
  wire within_quarter = (ef > -`MW_FLL_OUTSIDE_LIMIT) && (ef < `MW_FLL_OUTSIDE_LIMIT);
  wire unused_step = &{1'b0, li_step[LOCKF_W], lq_step[LOCKF_W]};

  always @(posedge clk) begin
    case (step)
      `MW_LSTEP_IDLE: begin
        if (start) begin
          mode_start_reg <= seed ? `MW_LMODE_WIDE : in_mode;
          hand_off_reg <= 1'b0;
          lock_lost_reg <= 1'b0;
          li_reg <= seed ? {LOCKF_W{1'b0}} : in_li;
          lq_reg <= seed ? {LOCKF_W{1'b0}} : in_lq;
          lcount_reg <= seed ? {COUNT_W{1'b0}} : in_lcount;
          mode_reg <= seed ? `MW_LMODE_WIDE : in_mode;
          outside_reg <= seed ? {OUTSIDE_W{1'b0}} : outside_in;
        end
      end

      // filter of the prompt magnitudes
      `MW_LSTEP_GAIN_K2: begin
        abs_i_reg <= dump_ip[ACC_W-1] ? -dump_ip : dump_ip;
        abs_q_reg <= dump_qp[ACC_W-1] ? -dump_qp : dump_qp;
      end
      `MW_LSTEP_TAKE_K2: begin
        li_delta_reg <= $signed({1'b0, abs_i_reg, 8'd0}) - $signed({1'b0, li_reg});
        lq_delta_reg <= $signed({1'b0, abs_q_reg, 8'd0}) - $signed({1'b0, lq_reg});
      end
      `MW_LSTEP_TAKE_K1: begin
        li_step_reg <= li_step[LOCKF_W-1:0];
        lq_step_reg <= lq_step[LOCKF_W-1:0];
      end
      `MW_LSTEP_LOCK_FILT: begin
        li_reg <= li_reg + li_step_reg;
        lq_reg <= lq_reg + lq_step_reg;
      end

      // ratio test and the count
      `MW_LSTEP_LOCK_PASS: pass_reg <= li_scaled > product;
      `MW_LSTEP_LOCK_COUNT: begin
        case (mode_start_reg)
          `MW_LMODE_NARROW: begin
            if (!pass_reg) begin
              lcount_reg <= {COUNT_W{1'b0}};
            end else if (lcount_inc >= hand_off_count) begin
              mode_reg <= `MW_LMODE_TRIAL;
              lcount_reg <= {COUNT_W{1'b0}};
              hand_off_reg <= 1'b1;
            end else begin
              lcount_reg <= lcount_inc[COUNT_W-1:0];
            end
          end
          // one failing dump ends the trial, and the FLL takes over again
          `MW_LMODE_TRIAL: begin
            if (!pass_reg) begin
              mode_reg   <= `MW_LMODE_NARROW;
              lcount_reg <= {COUNT_W{1'b0}};
            end else if (lcount_inc >= {1'b0, lock_n_lock}) begin
              mode_reg   <= `MW_LMODE_LOCKED;
              lcount_reg <= {COUNT_W{1'b0}};
            end else begin
              lcount_reg <= lcount_inc[COUNT_W-1:0];
            end
          end
          `MW_LMODE_LOCKED: begin
            if (pass_reg) begin
              lcount_reg <= {COUNT_W{1'b0}};
            end else if (lcount_inc >= {1'b0, lock_n_loss}) begin
              mode_reg <= `MW_LMODE_WIDE;
              lcount_reg <= {COUNT_W{1'b0}};
              outside_reg <= {OUTSIDE_W{1'b0}};
              lock_lost_reg <= 1'b1;
            end else begin
              lcount_reg <= lcount_inc[COUNT_W-1:0];
            end
          end
          default: ;
        endcase
      end

      // settle count of the wide FLL
      `MW_LSTEP_GAIN_F2: begin
        if (mode_start_reg == `MW_LMODE_WIDE && prev_valid) begin
          if (!settled) begin
            lcount_reg <= {COUNT_W{1'b0}};
          end else if (lcount_inc >= {1'b0, `MW_FLL_SETTLE_N}) begin
            mode_reg   <= `MW_LMODE_NARROW;
            lcount_reg <= {COUNT_W{1'b0}};
          end else begin
            lcount_reg <= lcount_inc[COUNT_W-1:0];
          end
        end

        // return to the wide FLL
        // the narrow FLL and the PLL both hold the alias 500 Hz away, and only the four-quadrant
        // reading tells it from the signal
        if (mode_start_reg != `MW_LMODE_WIDE && mode_reg != `MW_LMODE_WIDE && prev_valid) begin
          if (within_quarter) begin
            outside_reg <= {OUTSIDE_W{1'b0}};
          end else if (outside_inc >= `MW_FLL_OUTSIDE_N) begin
            mode_reg <= `MW_LMODE_WIDE;
            lcount_reg <= {COUNT_W{1'b0}};
            outside_reg <= {OUTSIDE_W{1'b0}};
            lock_lost_reg <= mode_start_reg == `MW_LMODE_LOCKED;
          end else begin
            outside_reg <= outside_inc[OUTSIDE_W-1:0];
          end
        end
      end
      default: ;
    endcase
  end

  assign state_out = {li_reg, lq_reg, lcount_reg, mode_reg};
  assign mode_start = mode_start_reg;
  assign locked_start = mode_start_reg == `MW_LMODE_LOCKED;
  assign lq_upper = lq_reg[LOCKF_W-1:8];
  assign locked = mode_reg == `MW_LMODE_LOCKED;
  assign fll = (mode_reg == `MW_LMODE_WIDE) || (mode_reg == `MW_LMODE_NARROW);
  assign hand_off = hand_off_reg;
  assign to_wide = (mode_start_reg != `MW_LMODE_WIDE) && (mode_reg == `MW_LMODE_WIDE);
  assign outside_out = outside_reg;
  assign lock_lost = lock_lost_reg;

endmodule
