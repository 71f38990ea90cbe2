`include "mw_defs.vh"

module mw_disc_meas (
    input wire clk,
    input wire rst_n,

    input  wire start,
    output wire done,

    input wire                   valid,
    input wire                   same_period,
    input wire [ `MW_BIAS_W-1:0] bias,
    input wire [ `MW_BIAS_W-1:0] blast,
    input wire [ `MW_RATE_W-1:0] rate,
    input wire [ `MW_BIAS_W-1:0] bavg,
    input wire [`MW_SHIFT_W-1:0] rate_shift,
    input wire [`MW_SHIFT_W-1:0] avg_shift,

    output reg         math_start,
    output reg  [ 2:0] math_kind,
    output reg  [ 1:0] math_op,
    output reg  [95:0] math_a,
    output reg  [95:0] math_b,
    output reg  [ 6:0] math_shift,
    input  wire        math_done,
    input  wire [95:0] math_result,

    output wire                  rate_write,
    output wire                  bavg_write,
    output wire [`MW_BIAS_W-1:0] value
);

  localparam W = 96;

  localparam OP_ADD = 2'd0;
  localparam OP_SUB = 2'd1;

  // arithmetic request kinds
  localparam KIND_ALU = 3'd0;
  localparam KIND_RATE = 3'd3;
  localparam KIND_FILT = 3'd4;

  // steps
  localparam ST_IDLE = 4'd0;
  localparam ST_RT_SUB = 4'd1;
  localparam ST_RT_RATE = 4'd2;
  localparam ST_RT_FILT = 4'd3;
  localparam ST_RT_WRITE = 4'd4;
  localparam ST_AVG = 4'd5;
  localparam ST_AVG_FILT = 4'd6;
  localparam ST_AVG_WRITE = 4'd7;
  localparam ST_AVG_INIT = 4'd8;
  localparam ST_DONE = 4'd9;

  reg [  3:0] st_reg;
  reg         issued_reg;
  reg [W-1:0] tmp_reg;
  reg         avg_init_reg;

  function [W-1:0] sext;
    input [`MW_BIAS_W-1:0] x;
    begin
      sext = {{(W - `MW_BIAS_W) {x[`MW_BIAS_W-1]}}, x};
    end
  endfunction

  // arithmetic requests of each step
  always @* begin
    math_start = !issued_reg;
    math_kind  = KIND_ALU;
    math_op    = OP_ADD;
    math_a     = tmp_reg;
    math_b     = {W{1'b0}};
    math_shift = 7'd0;
    case (st_reg)
      ST_RT_SUB: begin
        math_op = OP_SUB;
        math_a  = sext(bias);
        math_b  = sext(blast);
      end
      ST_RT_RATE: begin
        math_kind = KIND_RATE;
      end
      ST_RT_FILT: begin
        math_kind  = KIND_FILT;
        math_b     = sext(rate);
        math_shift = {2'b00, rate_shift};
      end
      ST_AVG_FILT: begin
        math_kind  = KIND_FILT;
        math_b     = sext(bavg);
        math_shift = {2'b00, avg_shift};
      end
      default: begin
        math_start = 1'b0;
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      st_reg       <= ST_IDLE;
      issued_reg   <= 1'b0;
      tmp_reg      <= {W{1'b0}};
      avg_init_reg <= 1'b0;
    end else begin
      if (math_done) begin
        issued_reg <= 1'b0;
      end else if (math_start) begin
        issued_reg <= 1'b1;
      end

      case (st_reg)
        // rate from the change of bias, then the filtered bias
        ST_IDLE: begin
          if (start) begin
            if (!valid) begin
              st_reg <= ST_DONE;
            end else if (same_period) begin
              st_reg <= ST_RT_SUB;
            end else begin
              st_reg <= ST_AVG;
            end
          end
        end

        ST_RT_SUB, ST_RT_RATE, ST_RT_FILT, ST_AVG_FILT: begin
          if (math_done) begin
            tmp_reg <= math_result;
            st_reg  <= st_reg + 4'd1;
          end
        end

        ST_RT_WRITE: begin
          st_reg <= ST_AVG;
        end

        // the first valid epoch since reset takes the bias as it stands
        ST_AVG: begin
          if (!avg_init_reg) begin
            tmp_reg      <= sext(bias);
            avg_init_reg <= 1'b1;
            st_reg       <= ST_AVG_INIT;
          end else begin
            tmp_reg <= sext(bias);
            st_reg  <= ST_AVG_FILT;
          end
        end

        ST_AVG_WRITE, ST_AVG_INIT: begin
          st_reg <= ST_DONE;
        end

        default: begin
          st_reg <= ST_IDLE;
        end
      endcase
    end
  end

  assign done       = (st_reg == ST_DONE);
  assign rate_write = (st_reg == ST_RT_WRITE);
  assign bavg_write = (st_reg == ST_AVG_WRITE) || (st_reg == ST_AVG_INIT);
  assign value      = tmp_reg[63:0];

endmodule
