`include "mw_defs.vh"

module mw_disc_ref (
    input wire clk,
    input wire rst_n,

    input  wire start,
    output wire done,

    input wire learn,
    input wire preset_take,

    input  wire                   rest_start,
    input  wire                   rest_count,
    input  wire [`MW_SHIFT_W-1:0] drift_shift,
    output wire                   rested,

    input wire [     `MW_BIAS_W-1:0] integ,
    input wire [     `MW_RATE_W-1:0] drift,
    input wire [     `MW_GAIN_W-1:0] kp,
    input wire [     `MW_GAIN_W-1:0] ki,
    input wire [`MW_PERIOD_MS_W-1:0] period,

    output reg         math_start,
    output reg  [ 2:0] math_kind,
    output reg  [ 1:0] math_op,
    output reg  [95:0] math_a,
    output reg  [95:0] math_b,
    output reg  [ 6:0] math_shift,
    input  wire        math_done,
    input  wire [95:0] math_result,

    output wire [          95:0] value,
    input  wire [`MW_BIAS_W-1:0] bound_out,

    output wire [     `MW_BIAS_W-1:0] iref,
    output wire [     `MW_GAIN_W-1:0] kp_ref,
    output wire [     `MW_GAIN_W-1:0] ki_ref,
    output wire [`MW_PERIOD_MS_W-1:0] period_ref
);

  localparam W = 96;

  localparam OP_ADD = 2'd0;
  localparam OP_RND = 2'd3;

  // arithmetic request kinds
  localparam KIND_ALU = 3'd0;
  localparam KIND_DRIFT = 3'd2;

  // steps
  localparam ST_IDLE = 3'd0;
  localparam ST_DP = 3'd1;
  localparam ST_RND = 3'd2;
  localparam ST_ADD = 3'd3;
  localparam ST_BOUND = 3'd4;

  reg [                2:0] st_reg;
  reg                       issued_reg;
  reg [              W-1:0] tmp_reg;
  reg [     `MW_BIAS_W-1:0] iref_reg;
  reg                       ref_set_reg;
  reg [     `MW_GAIN_W-1:0] kp_ref_reg;
  reg [     `MW_GAIN_W-1:0] ki_ref_reg;
  reg [`MW_PERIOD_MS_W-1:0] period_ref_reg;
  reg [               31:0] rest_reg;

  function [W-1:0] sext;
    input [`MW_BIAS_W-1:0] x;
    begin
      sext = {{(W - `MW_BIAS_W) {x[`MW_BIAS_W-1]}}, x};
    end
  endfunction

  // the reference follows I while the drift is learned or before it ever was
  wire settled = learn && (rest_reg == 32'd0);
  wire follow = start && (st_reg == ST_IDLE) && (settled || !ref_set_reg);

  // arithmetic requests of each step
  always @* begin
    math_start = !issued_reg;
    math_kind  = KIND_ALU;
    math_op    = OP_ADD;
    math_a     = tmp_reg;
    math_b     = {W{1'b0}};
    math_shift = 7'd0;
    case (st_reg)
      ST_DP: begin
        math_kind = KIND_DRIFT;
        math_a    = sext(drift);
      end
      ST_RND: begin
        math_op    = OP_RND;
        math_shift = 7'd16;
      end
      ST_ADD: begin
        math_a = sext(iref_reg);
        math_b = tmp_reg;
      end
      default: begin
        math_start = 1'b0;
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      st_reg         <= ST_IDLE;
      issued_reg     <= 1'b0;
      tmp_reg        <= {W{1'b0}};
      iref_reg       <= {`MW_BIAS_W{1'b0}};
      ref_set_reg    <= 1'b0;
      kp_ref_reg     <= {`MW_GAIN_W{1'b0}};
      ki_ref_reg     <= {`MW_GAIN_W{1'b0}};
      period_ref_reg <= {`MW_PERIOD_MS_W{1'b0}};
      rest_reg       <= 32'd0;
    end else begin
      if (math_done) begin
        issued_reg <= 1'b0;
      end else if (math_start) begin
        issued_reg <= 1'b1;
      end

      // drift learning rests for 2^DRIFT_SHIFT steering epochs after a loop event
      if (rest_start) begin
        rest_reg <= 32'd1 << drift_shift;
      end else if (rest_count && (rest_reg != 32'd0)) begin
        rest_reg <= rest_reg - 32'd1;
      end

      // a preset sets the reference to the bounded preset
      if (preset_take) begin
        iref_reg       <= bound_out;
        ref_set_reg    <= 1'b1;
        kp_ref_reg     <= kp;
        ki_ref_reg     <= ki;
        period_ref_reg <= period;
      end

      case (st_reg)
        ST_IDLE: begin
          if (follow) begin
            iref_reg <= integ;
            if (settled) begin
              ref_set_reg    <= 1'b1;
              kp_ref_reg     <= kp;
              ki_ref_reg     <= ki;
              period_ref_reg <= period;
            end
          end else if (start) begin
            st_reg <= ST_DP;
          end
        end

        // otherwise it runs on by the drift
        ST_DP, ST_RND, ST_ADD: begin
          if (math_done) begin
            tmp_reg <= math_result;
            st_reg  <= st_reg + 3'd1;
          end
        end

        ST_BOUND: begin
          iref_reg <= bound_out;
          st_reg   <= ST_IDLE;
        end

        default: begin
          st_reg <= ST_IDLE;
        end
      endcase
    end
  end

  assign done       = follow || (st_reg == ST_BOUND);
  assign rested     = (rest_reg == 32'd0);
  assign value      = tmp_reg;
  assign iref       = iref_reg;
  assign kp_ref     = kp_ref_reg;
  assign ki_ref     = ki_ref_reg;
  assign period_ref = period_ref_reg;

endmodule
