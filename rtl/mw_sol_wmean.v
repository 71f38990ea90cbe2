`include "mw_defs.vh"

module mw_sol_wmean (
    input wire clk,
    input wire rst_n,

    input  wire start,
    output wire done,

    input wire [`MW_NCH-1:0] mask,
    input wire               prev,

    output wire [    `MW_CH_W-1:0] ch,
    input  wire [  `MW_BIAS_W-1:0] res_this,
    input  wire [  `MW_BIAS_W-1:0] prev_this,
    input  wire [`MW_WEIGHT_W-1:0] weight_this,
    output wire [  `MW_STEP_W-1:0] val_hi,
    input  wire [  `MW_STEP_W-1:0] val_fix,

    output reg         math_start,
    output reg  [ 1:0] math_kind,
    output reg  [95:0] math_a,
    output reg  [95:0] math_b,
    input  wire        math_done,
    input  wire [95:0] math_result,

    output wire [95:0] value
);

  localparam W = 96;
  localparam NCH = `MW_NCH;
  localparam [`MW_CH_W-1:0] LAST_CH = NCH - 1;

  // arithmetic request kinds
  localparam KIND_ALU = 2'd0;
  localparam KIND_WMUL = 2'd2;
  localparam KIND_MEAN = 2'd3;

  // steps
  localparam ST_IDLE = 3'd0;
  localparam ST_CH = 3'd1;
  localparam ST_VAL = 3'd2;
  localparam ST_CORR = 3'd3;
  localparam ST_MUL = 3'd4;
  localparam ST_ACC = 3'd5;
  localparam ST_MEAN = 3'd6;
  localparam ST_DONE = 3'd7;

  reg [             2:0] st_reg;
  reg                    issued_reg;
  reg [    `MW_CH_W-1:0] ch_reg;
  reg [           W-1:0] tmp_reg;
  reg [           W-1:0] acc_reg;
  reg [            31:0] wsum_reg;
  reg [  `MW_BIAS_W-1:0] val_reg;
  reg [`MW_WEIGHT_W-1:0] weight_reg;

  // arithmetic requests of each step
  always @* begin
    math_start = !issued_reg;
    math_kind  = KIND_ALU;
    math_a     = acc_reg;
    math_b     = tmp_reg;
    case (st_reg)
      ST_MUL: begin
        math_kind = KIND_WMUL;
        math_a    = {{(W - `MW_WEIGHT_W) {1'b0}}, weight_reg};
        math_b    = {{(W - `MW_BIAS_W) {val_reg[`MW_BIAS_W-1]}}, val_reg};
      end
      ST_ACC: begin
      end
      ST_MEAN: begin
        math_kind = KIND_MEAN;
        math_b    = {{(W - 32) {1'b0}}, wsum_reg};
      end
      default: begin
        math_start = 1'b0;
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      st_reg     <= ST_IDLE;
      issued_reg <= 1'b0;
      ch_reg     <= {`MW_CH_W{1'b0}};
      tmp_reg    <= {W{1'b0}};
      acc_reg    <= {W{1'b0}};
      wsum_reg   <= 32'd0;
      val_reg    <= {`MW_BIAS_W{1'b0}};
      weight_reg <= {`MW_WEIGHT_W{1'b0}};
    end else begin
      if (math_done) begin
        issued_reg <= 1'b0;
      end else if (math_start) begin
        issued_reg <= 1'b1;
      end

      case (st_reg)
        ST_IDLE: begin
          if (start) begin
            acc_reg  <= {W{1'b0}};
            wsum_reg <= 32'd0;
            ch_reg   <= {`MW_CH_W{1'b0}};
            st_reg   <= ST_CH;
          end
        end

        ST_CH: begin
          if ((ch_reg < NCH) && mask[ch_reg]) begin
            st_reg <= ST_VAL;
          end else if (ch_reg == LAST_CH) begin
            st_reg <= ST_MEAN;
          end else begin
            ch_reg <= ch_reg + 1'b1;
          end
        end

        ST_VAL: begin
          val_reg    <= prev ? prev_this : res_this;
          weight_reg <= weight_this;
          st_reg     <= ST_CORR;
        end

        // kept residuals follow the steps since their epoch
        ST_CORR: begin
          if (prev) begin
            val_reg[63:32] <= val_fix;
          end
          wsum_reg <= wsum_reg + {{(32 - `MW_WEIGHT_W) {1'b0}}, weight_reg};
          st_reg   <= ST_MUL;
        end

        ST_MUL: begin
          if (math_done) begin
            tmp_reg <= math_result;
            st_reg  <= ST_ACC;
          end
        end

        ST_ACC: begin
          if (math_done) begin
            acc_reg <= math_result;
            if (ch_reg == LAST_CH) begin
              st_reg <= ST_MEAN;
            end else begin
              ch_reg <= ch_reg + 1'b1;
              st_reg <= ST_CH;
            end
          end
        end

        ST_MEAN: begin
          if (math_done) begin
            tmp_reg <= math_result;
            st_reg  <= ST_DONE;
          end
        end

        default: begin
          st_reg <= ST_IDLE;
        end
      endcase
    end
  end

  assign done   = (st_reg == ST_DONE);
  assign ch     = ch_reg;
  assign val_hi = val_reg[63:32];
  assign value  = tmp_reg;

endmodule
