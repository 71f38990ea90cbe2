`include "mw_defs.vh"

module mw_sol_offset (
    input wire clk,
    input wire rst_n,

    input  wire start,
    output wire done,

    input wire first,
    input wire same,
    input wire empty,

    input wire [  `MW_BIAS_W-1:0] raw,
    input wire [  `MW_BIAS_W-1:0] praw,
    input wire [  `MW_BIAS_W-1:0] mean_cur,
    input wire [  `MW_BIAS_W-1:0] mean_prev,
    input wire [  `MW_BIAS_W-1:0] toffs,
    input wire [`MW_THRESH_W-1:0] slew_limit,

    output reg         math_start,
    output reg  [ 1:0] math_op,
    output reg  [95:0] math_a,
    output reg  [95:0] math_b,
    input  wire        math_done,
    input  wire [95:0] math_result,

    output wire [`MW_BIAS_W-1:0] toffs_new,
    output wire [`MW_BIAS_W-1:0] bias_new
);

  localparam W = 96;

  localparam OP_ADD = 2'd0;
  localparam OP_SUB = 2'd1;

  // steps
  localparam ST_IDLE = 4'd0;
  localparam ST_A = 4'd1;
  localparam ST_B = 4'd2;
  localparam ST_C = 4'd3;
  localparam ST_EMPTY = 4'd4;
  localparam ST_SUM = 4'd5;
  localparam ST_SLEW = 4'd6;
  localparam ST_SLEW_OP = 4'd7;
  localparam ST_BIAS = 4'd8;
  localparam ST_DONE = 4'd9;

  reg [           3:0] st_reg;
  reg                  issued_reg;
  reg [         W-1:0] tmp_reg;
  reg [`MW_BIAS_W-1:0] step_reg;
  reg [`MW_BIAS_W-1:0] x_reg;
  reg                  slew_sub_reg;
  reg [`MW_BIAS_W-1:0] toffs_new_reg;
  reg [`MW_BIAS_W-1:0] bias_new_reg;

  function [W-1:0] sext;
    input [`MW_BIAS_W-1:0] value;
    begin
      sext = {{(W - `MW_BIAS_W) {value[`MW_BIAS_W-1]}}, value};
    end
  endfunction

  // slew limit with 16 fractional bits, moved past only when |x| is above it
  wire [47:0] slew_ext = {slew_limit, 16'd0};
  wire [`MW_BIAS_W-1:0] x_mag = x_reg[63] ? ~x_reg : x_reg;
  wire over = (x_mag[63:48] != 16'd0) || (x_mag[47:32] > slew_ext[47:32]) ||
      ((x_mag[47:32] == slew_ext[47:32]) &&
       (x_reg[63] ? (x_mag[31:0] >= slew_ext[31:0]) : (x_mag[31:0] > slew_ext[31:0])));

  // arithmetic requests of each step
  always @* begin
    math_start = !issued_reg;
    math_op    = OP_ADD;
    math_a     = tmp_reg;
    math_b     = {W{1'b0}};
    case (st_reg)
      ST_A: begin
        math_op = OP_SUB;
        math_a  = sext(raw);
        math_b  = sext(mean_cur);
      end
      ST_B: begin
        math_op = OP_SUB;
        math_a  = sext(mean_prev);
        math_b  = sext(praw);
      end
      ST_C: begin
        math_a = sext(step_reg);
        math_b = sext(tmp_reg[63:0]);
      end
      ST_EMPTY: begin
        math_op = OP_SUB;
        math_a  = sext(raw);
        math_b  = sext(praw);
      end
      ST_SUM: begin
        math_a = sext(toffs);
        math_b = sext(step_reg);
      end
      ST_SLEW_OP: begin
        math_op = slew_sub_reg ? OP_SUB : OP_ADD;
        math_a  = sext(x_reg);
        math_b  = {{(W - 48) {1'b0}}, slew_ext};
      end
      ST_BIAS: begin
        math_op = OP_SUB;
        math_a  = sext(raw);
        math_b  = sext(toffs_new_reg);
      end
      default: begin
        math_start = 1'b0;
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      st_reg        <= ST_IDLE;
      issued_reg    <= 1'b0;
      tmp_reg       <= {W{1'b0}};
      step_reg      <= {`MW_BIAS_W{1'b0}};
      x_reg         <= {`MW_BIAS_W{1'b0}};
      slew_sub_reg  <= 1'b0;
      toffs_new_reg <= {`MW_BIAS_W{1'b0}};
      bias_new_reg  <= {`MW_BIAS_W{1'b0}};
    end else begin
      if (math_done) begin
        issued_reg <= 1'b0;
      end else if (math_start) begin
        issued_reg <= 1'b1;
      end

      case (st_reg)
        // step of the set change, then the offset
        ST_IDLE: begin
          if (start) begin
            if (first) begin
              toffs_new_reg <= {`MW_BIAS_W{1'b0}};
              st_reg        <= ST_BIAS;
            end else if (same) begin
              step_reg <= {`MW_BIAS_W{1'b0}};
              st_reg   <= ST_SUM;
            end else if (empty) begin
              st_reg <= ST_EMPTY;
            end else begin
              st_reg <= ST_A;
            end
          end
        end

        ST_A: begin
          if (math_done) begin
            step_reg <= math_result[63:0];
            st_reg   <= ST_B;
          end
        end

        ST_B: begin
          if (math_done) begin
            tmp_reg <= math_result;
            st_reg  <= ST_C;
          end
        end

        ST_C, ST_EMPTY: begin
          if (math_done) begin
            step_reg <= math_result[63:0];
            st_reg   <= ST_SUM;
          end
        end

        // saturated sum, moved towards zero by the slew limit
        ST_SUM: begin
          if (math_done) begin
            if (math_result[W-1:63] == {(W - 63) {math_result[W-1]}}) begin
              x_reg <= math_result[63:0];
            end else begin
              x_reg <= math_result[W-1] ? {1'b1, 63'd0} : {1'b0, {63{1'b1}}};
            end
            st_reg <= ST_SLEW;
          end
        end

        ST_SLEW: begin
          slew_sub_reg <= !x_reg[63];
          if (over) begin
            st_reg <= ST_SLEW_OP;
          end else begin
            toffs_new_reg <= {`MW_BIAS_W{1'b0}};
            st_reg        <= ST_BIAS;
          end
        end

        ST_SLEW_OP: begin
          if (math_done) begin
            toffs_new_reg <= math_result[63:0];
            st_reg        <= ST_BIAS;
          end
        end

        ST_BIAS: begin
          if (math_done) begin
            bias_new_reg <= math_result[63:0];
            st_reg       <= ST_DONE;
          end
        end

        default: begin
          st_reg <= ST_IDLE;
        end
      endcase
    end
  end

  assign done      = (st_reg == ST_DONE);
  assign toffs_new = toffs_new_reg;
  assign bias_new  = bias_new_reg;

endmodule
