`include "mw_defs.vh"

module mw_disc_loop (
    input wire clk,
    input wire rst_n,

    input  wire start,
    output wire done,

    input wire                   hold,
    input wire                   measure,
    input wire                   valid,
    input wire                   drift_learn,
    input wire [ `MW_BIAS_W-1:0] bias,
    input wire [ `MW_GAIN_W-1:0] kp,
    input wire [ `MW_GAIN_W-1:0] ki,
    input wire [ `MW_BIAS_W-1:0] integ,
    input wire [ `MW_RATE_W-1:0] drift,
    input wire [`MW_SHIFT_W-1:0] drift_shift,
    input wire [  `MW_DAC_W-1:0] dac_center,
    input wire [  `MW_DAC_W-1:0] dac_min,
    input wire [  `MW_DAC_W-1:0] dac_max,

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
    output wire [          33:0] word,
    input  wire                  word_above,
    input  wire                  word_below,

    output wire                  integ_write,
    output wire [`MW_BIAS_W-1:0] integ_new,
    output wire                  drift_write,
    output wire                  word_run,
    output wire                  clamp_step,
    output wire [ `MW_DAC_W-1:0] dac_word,
    output wire                  sat_hi,
    output wire                  sat_lo,
    output wire                  clamped
);

  localparam W = 96;
  localparam WORD_W = 34;

  localparam OP_ADD = 2'd0;
  localparam OP_SUB = 2'd1;
  localparam OP_RND = 2'd3;

  // arithmetic request kinds
  localparam KIND_ALU = 3'd0;
  localparam KIND_GAIN = 3'd1;
  localparam KIND_DRIFT = 3'd2;
  localparam KIND_RATE = 3'd3;
  localparam KIND_FILT = 3'd4;

  // steps
  localparam ST_IDLE = 5'd0;
  localparam ST_INC = 5'd1;
  localparam ST_PTERM = 5'd2;
  localparam ST_HOLD_DP = 5'd3;
  localparam ST_HOLD = 5'd4;
  localparam ST_ADD = 5'd5;
  localparam ST_BOUND = 5'd6;
  localparam ST_U = 5'd7;
  localparam ST_RND = 5'd8;
  localparam ST_WORD = 5'd9;
  localparam ST_WORD_HI = 5'd10;
  localparam ST_CHECK = 5'd11;
  localparam ST_DRIFT = 5'd12;
  localparam ST_DR_RATE = 5'd13;
  localparam ST_DR_FILT = 5'd14;
  localparam ST_DR_WRITE = 5'd15;
  localparam ST_COMMIT = 5'd16;
  localparam ST_CLAMP = 5'd17;
  localparam ST_END = 5'd18;

  reg [           4:0] st_reg;
  reg                  issued_reg;
  reg [         W-1:0] tmp_reg;
  reg [`MW_BIAS_W-1:0] integ_new_reg;
  reg [`MW_BIAS_W-1:0] inc_reg;
  reg [`MW_BIAS_W-1:0] pterm_reg;
  reg [`MW_BIAS_W-1:0] u_reg;
  reg [    WORD_W-1:0] word_reg;
  reg                  word_carry_reg;
  reg                  refused_reg;
  reg                  word_run_reg;
  reg [ `MW_DAC_W-1:0] dac_word_reg;
  reg                  sat_hi_reg;
  reg                  sat_lo_reg;
  reg                  clamp_reg;

  function [W-1:0] sext;
    input [`MW_BIAS_W-1:0] x;
    begin
      sext = {{(W - `MW_BIAS_W) {x[`MW_BIAS_W-1]}}, x};
    end
  endfunction

  function [`MW_BIAS_W-1:0] sat64;
    input [W-1:0] x;
    begin
      if (x[W-1:63] == {(W - 63) {x[W-1]}}) sat64 = x[63:0];
      else if (x[W-1]) sat64 = {1'b1, 63'd0};
      else sat64 = {1'b0, {63{1'b1}}};
    end
  endfunction

  wire inc_pos = !inc_reg[63] && (inc_reg != 64'd0);
  wire inc_neg = inc_reg[63];

  // arithmetic requests of each step
  always @* begin
    math_start = !issued_reg;
    math_kind  = KIND_ALU;
    math_op    = OP_ADD;
    math_a     = tmp_reg;
    math_b     = {W{1'b0}};
    math_shift = 7'd0;
    case (st_reg)
      ST_INC: begin
        math_kind = KIND_GAIN;
        math_a    = {{(W - `MW_GAIN_W) {1'b0}}, ki};
        math_b    = sext(bias);
      end
      ST_PTERM: begin
        math_kind = KIND_GAIN;
        math_a    = {{(W - `MW_GAIN_W) {1'b0}}, kp};
        math_b    = sext(bias);
      end
      ST_HOLD_DP: begin
        math_kind = KIND_DRIFT;
        math_a    = sext(drift);
      end
      ST_HOLD: begin
        math_op    = OP_RND;
        math_shift = 7'd16;
      end
      ST_ADD: begin
        math_a = sext(integ);
        math_b = sext(inc_reg);
      end
      ST_U: begin
        math_a = sext(pterm_reg);
        math_b = sext(integ_new_reg);
      end
      ST_RND: begin
        math_op    = OP_RND;
        math_a     = sext(u_reg);
        math_shift = 7'd32;
      end
      ST_DRIFT: begin
        math_op = OP_SUB;
        math_a  = sext(integ_new_reg);
        math_b  = sext(integ);
      end
      ST_DR_RATE: begin
        math_kind = KIND_RATE;
      end
      ST_DR_FILT: begin
        math_kind  = KIND_FILT;
        math_b     = sext(drift);
        math_shift = {2'b00, drift_shift};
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
      integ_new_reg  <= {`MW_BIAS_W{1'b0}};
      inc_reg        <= {`MW_BIAS_W{1'b0}};
      pterm_reg      <= {`MW_BIAS_W{1'b0}};
      u_reg          <= {`MW_BIAS_W{1'b0}};
      word_reg       <= {WORD_W{1'b0}};
      word_carry_reg <= 1'b0;
      refused_reg    <= 1'b0;
      word_run_reg   <= 1'b0;
      dac_word_reg   <= {`MW_DAC_W{1'b0}};
      sat_hi_reg     <= 1'b0;
      sat_lo_reg     <= 1'b0;
      clamp_reg      <= 1'b0;
    end else begin
      if (math_done) begin
        issued_reg <= 1'b0;
      end else if (math_start) begin
        issued_reg <= 1'b1;
      end

      case (st_reg)
        ST_IDLE: begin
          if (start) begin
            refused_reg  <= 1'b0;
            word_run_reg <= 1'b0;
            if (hold) begin
              pterm_reg <= {`MW_BIAS_W{1'b0}};
              st_reg    <= ST_HOLD_DP;
            end else if (!measure && valid) begin
              st_reg <= ST_INC;
            end else begin
              st_reg <= ST_END;
            end
          end
        end

        ST_INC, ST_HOLD: begin
          if (math_done) begin
            inc_reg <= math_result[63:0];
            st_reg  <= (st_reg == ST_INC) ? ST_PTERM : ST_ADD;
          end
        end

        ST_PTERM: begin
          if (math_done) begin
            pterm_reg <= math_result[63:0];
            st_reg    <= ST_ADD;
          end
        end

        ST_HOLD_DP, ST_ADD, ST_RND, ST_DRIFT, ST_DR_RATE, ST_DR_FILT: begin
          if (math_done) begin
            tmp_reg <= math_result;
            st_reg  <= st_reg + 5'd1;
          end
        end

        ST_BOUND: begin
          integ_new_reg <= bound_out;
          st_reg        <= ST_U;
        end

        ST_U: begin
          if (math_done) begin
            u_reg  <= sat64(math_result);
            st_reg <= ST_RND;
          end
        end

        // word in two limbs: the centre, then the carry into the upper bits
        ST_WORD: begin
          {word_carry_reg, word_reg[`MW_DAC_W-1:0]} <= {1'b0, dac_center} +
              {1'b0, tmp_reg[`MW_DAC_W-1:0]};
          st_reg <= ST_WORD_HI;
        end

        ST_WORD_HI: begin
          word_reg[WORD_W-1:`MW_DAC_W] <= tmp_reg[WORD_W-1:`MW_DAC_W] +
              {{(WORD_W - `MW_DAC_W - 1) {1'b0}}, word_carry_reg};
          st_reg <= ST_CHECK;
        end

        // an increment that deepens saturation is refused and the word formed again
        ST_CHECK: begin
          if (!refused_reg && ((word_above && inc_pos) || (word_below && inc_neg))) begin
            refused_reg   <= 1'b1;
            integ_new_reg <= integ;
            st_reg        <= ST_U;
          end else if (drift_learn) begin
            st_reg <= ST_DRIFT;
          end else begin
            st_reg <= ST_COMMIT;
          end
        end

        ST_DR_WRITE: begin
          st_reg <= ST_COMMIT;
        end

        ST_COMMIT: begin
          word_run_reg <= 1'b1;
          st_reg       <= ST_CLAMP;
        end

        ST_CLAMP: begin
          if (word_above) begin
            dac_word_reg <= dac_max;
          end else if (word_below) begin
            dac_word_reg <= dac_min;
          end else begin
            dac_word_reg <= word_reg[`MW_DAC_W-1:0];
          end
          sat_hi_reg <= word_above;
          sat_lo_reg <= !word_above && word_below;
          clamp_reg  <= word_above || word_below;
          st_reg     <= ST_END;
        end

        default: begin
          st_reg <= ST_IDLE;
        end
      endcase
    end
  end

  assign done        = (st_reg == ST_END);
  assign value       = tmp_reg;
  assign word        = word_reg;
  assign integ_write = (st_reg == ST_COMMIT);
  assign integ_new   = integ_new_reg;
  assign drift_write = (st_reg == ST_DR_WRITE);
  assign word_run    = word_run_reg;
  assign clamp_step  = (st_reg == ST_CLAMP);
  assign dac_word    = dac_word_reg;
  assign sat_hi      = sat_hi_reg;
  assign sat_lo      = sat_lo_reg;
  assign clamped     = clamp_reg;

endmodule
