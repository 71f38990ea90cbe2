`include "mw_defs.vh"

module mw_loop_lock #(
    parameter STATE_W = 61
) (
    input wire clk,

    input wire [`MW_LSTEP_W-1:0] step,
    input wire                   start,
    input wire                   seed,

    input  wire [STATE_W-1:0] state_in,
    output wire [STATE_W-1:0] state_out,

    input wire [3:0] lock_alpha,
    input wire [7:0] lock_n_lock,
    input wire [7:0] lock_n_loss,

    input wire signed [`MW_ACC_W-1:0] dump_ip,
    input wire signed [`MW_ACC_W-1:0] dump_qp,
    input wire        [         25:0] product,

    output wire        locked_start,
    output wire [17:0] lq_upper,
    output wire        locked,
    output wire        lock_lost
);

  localparam ACC_W = `MW_ACC_W;
  localparam LOCKF_W = 26;
  localparam COUNT_W = 8;
  localparam FIELDS_W = 2 * LOCKF_W + COUNT_W + 1;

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
  wire in_locked;

  assign {in_li, in_lq, in_lcount, in_locked} = state_in;

  // filtered prompt magnitudes and the count
  reg [LOCKF_W-1:0] li_reg;
  reg [LOCKF_W-1:0] lq_reg;
  reg [COUNT_W-1:0] lcount_reg;
  reg locked_reg;
  reg locked_start_reg;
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
  wire [25:0] li_scaled = {4'd0, li_reg[LOCKF_W-1:8], 4'd0};
  wire unused_step = &{1'b0, li_step[LOCKF_W], lq_step[LOCKF_W]};

  always @(posedge clk) begin
    case (step)
      `MW_LSTEP_IDLE: begin
        if (start) begin
          locked_start_reg <= !seed && in_locked;
          lock_lost_reg <= 1'b0;
          li_reg <= seed ? {LOCKF_W{1'b0}} : in_li;
          lq_reg <= seed ? {LOCKF_W{1'b0}} : in_lq;
          lcount_reg <= seed ? {COUNT_W{1'b0}} : in_lcount;
          locked_reg <= !seed && in_locked;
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
        if (!locked_start_reg) begin
          if (!pass_reg) begin
            lcount_reg <= {COUNT_W{1'b0}};
          end else if (lcount_inc >= {1'b0, lock_n_lock}) begin
            locked_reg <= 1'b1;
            lcount_reg <= {COUNT_W{1'b0}};
          end else begin
            lcount_reg <= lcount_inc[COUNT_W-1:0];
          end
        end else begin
          if (pass_reg) begin
            lcount_reg <= {COUNT_W{1'b0}};
          end else if (lcount_inc >= {1'b0, lock_n_loss}) begin
            locked_reg <= 1'b0;
            lcount_reg <= {COUNT_W{1'b0}};
            lock_lost_reg <= 1'b1;
          end else begin
            lcount_reg <= lcount_inc[COUNT_W-1:0];
          end
        end
      end
      default: ;
    endcase
  end

  assign state_out = {li_reg, lq_reg, lcount_reg, locked_reg};
  assign locked_start = locked_start_reg;
  assign lq_upper = lq_reg[LOCKF_W-1:8];
  assign locked = locked_reg;
  assign lock_lost = lock_lost_reg;

endmodule
