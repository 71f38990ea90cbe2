`include "mw_defs.vh"

module mw_sol_median (
    input wire clk,
    input wire rst_n,

    input  wire start,
    output wire done,

    input wire [     `MW_NCH-1:0] elig,
    input wire [`MW_THRESH_W-1:0] thresh,

    output wire [`MW_CH_W-1:0] ch,
    input wire [`MW_BIAS_W-1:0] res_this,
    input wire [`MW_NCH-1:0] below,

    output reg         math_start,
    output reg  [ 1:0] math_op,
    output reg  [95:0] math_a,
    output reg  [95:0] math_b,
    output reg  [ 6:0] math_shift,
    input  wire        math_done,
    input  wire [95:0] math_result,

    output wire [`MW_NCH-1:0] rej
);

  localparam W = 96;
  localparam NCH = `MW_NCH;
  localparam [`MW_CH_W-1:0] LAST_CH = NCH - 1;

  localparam OP_ADD = 2'd0;
  localparam OP_SUB = 2'd1;
  localparam OP_RND = 2'd3;

  // steps
  localparam ST_IDLE = 4'd0;
  localparam ST_RANK = 4'd1;
  localparam ST_RANK_LAST = 4'd2;
  localparam ST_ADD = 4'd3;
  localparam ST_RND = 4'd4;
  localparam ST_REJ = 4'd5;
  localparam ST_REJ_SUB = 4'd6;
  localparam ST_REJ_CHECK = 4'd7;
  localparam ST_DONE = 4'd8;

  reg [           3:0] st_reg;
  reg                  issued_reg;
  reg [  `MW_CH_W-1:0] ch_reg;
  reg [         W-1:0] tmp_reg;
  reg [       NCH-1:0] below_reg;
  reg [`MW_BIAS_W-1:0] cand_reg;
  reg                  cand_elig_reg;
  reg [`MW_BIAS_W-1:0] med_lo_reg;
  reg [`MW_BIAS_W-1:0] med_hi_reg;
  reg [`MW_BIAS_W-1:0] med_reg;
  reg [       NCH-1:0] rej_reg;

  function [W-1:0] sext;
    input [`MW_BIAS_W-1:0] x;
    begin
      sext = {{(W - `MW_BIAS_W) {x[`MW_BIAS_W-1]}}, x};
    end
  endfunction

  function [3:0] popcount;
    input [NCH-1:0] bits;
    integer k;
    begin
      popcount = 4'd0;
      for (k = 0; k < NCH; k = k + 1) popcount = popcount + {3'd0, bits[k]};
    end
  endfunction

  // rank positions of the two middle values
  wire [3:0] rank_count = popcount(below_reg);
  wire [3:0] elig_count = popcount(elig);
  wire [3:0] rank_low = (elig_count - 4'd1) >> 1;
  wire [3:0] rank_high = elig_count >> 1;

  // |r - m| above the threshold with 16 fractional bits, a value exactly at it kept
  wire [W-1:0] mag = tmp_reg[W-1] ? ~tmp_reg : tmp_reg;
  wire [47:0] limit = {thresh, 16'd0};
  wire over = (mag[W-1:48] != {(W - 48) {1'b0}}) || (mag[47:32] > limit[47:32]) ||
      ((mag[47:32] == limit[47:32]) &&
       (tmp_reg[W-1] ? (mag[31:0] >= limit[31:0]) : (mag[31:0] > limit[31:0])));

  // arithmetic requests of each step
  always @* begin
    math_start = !issued_reg;
    math_op    = OP_ADD;
    math_a     = tmp_reg;
    math_b     = {W{1'b0}};
    math_shift = 7'd0;
    case (st_reg)
      ST_ADD: begin
        math_a = sext(med_lo_reg);
        math_b = sext(med_hi_reg);
      end
      ST_RND: begin
        math_op    = OP_RND;
        math_shift = 7'd1;
      end
      ST_REJ_SUB: begin
        math_op = OP_SUB;
        math_a  = sext(res_this);
        math_b  = sext(med_reg);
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
      ch_reg        <= {`MW_CH_W{1'b0}};
      tmp_reg       <= {W{1'b0}};
      below_reg     <= {NCH{1'b0}};
      cand_reg      <= {`MW_BIAS_W{1'b0}};
      cand_elig_reg <= 1'b0;
      med_lo_reg    <= {`MW_BIAS_W{1'b0}};
      med_hi_reg    <= {`MW_BIAS_W{1'b0}};
      med_reg       <= {`MW_BIAS_W{1'b0}};
      rej_reg       <= {NCH{1'b0}};
    end else begin
      if (math_done) begin
        issued_reg <= 1'b0;
      end else if (math_start) begin
        issued_reg <= 1'b1;
      end

      case (st_reg)
        ST_IDLE: begin
          if (start) begin
            ch_reg        <= {`MW_CH_W{1'b0}};
            cand_elig_reg <= 1'b0;
            rej_reg       <= {NCH{1'b0}};
            if ((elig_count >= 4'd3) && (thresh != {`MW_THRESH_W{1'b0}})) begin
              st_reg <= ST_RANK;
            end else begin
              st_reg <= ST_DONE;
            end
          end
        end

        // one channel a clock, its rank counted in the clock after
        ST_RANK, ST_RANK_LAST: begin
          if (cand_elig_reg && (rank_count == rank_low)) begin
            med_lo_reg <= cand_reg;
          end
          if (cand_elig_reg && (rank_count == rank_high)) begin
            med_hi_reg <= cand_reg;
          end
          below_reg     <= below;
          cand_reg      <= res_this;
          cand_elig_reg <= (ch_reg < NCH) && elig[ch_reg] && (st_reg == ST_RANK);
          if (st_reg == ST_RANK_LAST) begin
            st_reg <= ST_ADD;
          end else if (ch_reg == LAST_CH) begin
            st_reg <= ST_RANK_LAST;
          end else begin
            ch_reg <= ch_reg + 1'b1;
          end
        end

        ST_ADD: begin
          if (math_done) begin
            tmp_reg <= math_result;
            st_reg  <= ST_RND;
          end
        end

        ST_RND: begin
          if (math_done) begin
            med_reg <= math_result[63:0];
            ch_reg  <= {`MW_CH_W{1'b0}};
            st_reg  <= ST_REJ;
          end
        end

        // rejection test of each eligible channel
        ST_REJ: begin
          if ((ch_reg < NCH) && elig[ch_reg]) begin
            st_reg <= ST_REJ_SUB;
          end else if (ch_reg == LAST_CH) begin
            st_reg <= ST_DONE;
          end else begin
            ch_reg <= ch_reg + 1'b1;
          end
        end

        ST_REJ_SUB: begin
          if (math_done) begin
            tmp_reg <= math_result;
            st_reg  <= ST_REJ_CHECK;
          end
        end

        ST_REJ_CHECK: begin
          rej_reg[ch_reg] <= over;
          if (ch_reg == LAST_CH) begin
            st_reg <= ST_DONE;
          end else begin
            ch_reg <= ch_reg + 1'b1;
            st_reg <= ST_REJ;
          end
        end

        default: begin
          st_reg <= ST_IDLE;
        end
      endcase
    end
  end

  assign done = (st_reg == ST_DONE);
  assign ch   = ch_reg;
  assign rej  = rej_reg;

endmodule
