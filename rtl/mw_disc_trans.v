`include "mw_defs.vh"

module mw_disc_trans (
    input wire clk,
    input wire rst_n,

    input  wire start,
    output wire done,

    input wire                  hold,
    input wire                  hold_new,
    input wire [`MW_GAIN_W-1:0] kpeff,
    input wire [`MW_GAIN_W-1:0] kpeff_new,
    input wire [`MW_GAIN_W-1:0] kp_ref,
    input wire [`MW_GAIN_W-1:0] ki_ref,
    input wire [`MW_RATE_W-1:0] drift,
    input wire [`MW_BIAS_W-1:0] blast,
    input wire [`MW_BIAS_W-1:0] integ,
    input wire [`MW_BIAS_W-1:0] iref,

    output reg         math_start,
    output reg  [ 2:0] math_kind,
    output reg  [ 1:0] math_op,
    output reg  [95:0] math_a,
    output reg  [95:0] math_b,
    output reg  [ 6:0] math_shift,
    input  wire        math_done,
    input  wire [95:0] math_result,

    output wire [95:0] value,
    output wire        integ_write
);

  localparam W = 96;
  localparam MANT_W = 27;

  localparam [W-1:0] BSS_MAX = {{(W - 47) {1'b0}}, {47{1'b1}}};

  localparam OP_ADD = 2'd0;
  localparam OP_SUB = 2'd1;
  localparam OP_RND = 2'd3;

  // arithmetic request kinds
  localparam KIND_ALU = 3'd0;
  localparam KIND_GAIN = 3'd1;
  localparam KIND_DRIFT = 3'd2;
  localparam KIND_DIV = 3'd5;

  // steps
  localparam ST_IDLE = 4'd0;
  localparam ST_BSS_DP = 4'd1;
  localparam ST_BSS_ABS = 4'd2;
  localparam ST_BSS_DIV = 4'd3;
  localparam ST_BSS_RND = 4'd4;
  localparam ST_BSS_SAT = 4'd5;
  localparam ST_BSS_NEG = 4'd6;
  localparam ST_TR_GOLD = 4'd7;
  localparam ST_TR_GNEW = 4'd8;
  localparam ST_TR_SUB = 4'd9;
  localparam ST_TR_ADD = 4'd10;
  localparam ST_TR_BOUND = 4'd11;
  localparam ST_DONE = 4'd12;

  reg [           3:0] st_reg;
  reg                  issued_reg;
  reg [         W-1:0] tmp_reg;
  reg [`MW_BIAS_W-1:0] x_reg;
  reg [`MW_BIAS_W-1:0] gm_keep_reg;
  reg [`MW_BIAS_W-1:0] gm_x_reg;
  reg                  neg_reg;
  reg                  entry_reg;
  reg [    MANT_W-1:0] ki_mag_reg;

  function [W-1:0] sext;
    input [`MW_BIAS_W-1:0] x;
    begin
      sext = {{(W - `MW_BIAS_W) {x[`MW_BIAS_W-1]}}, x};
    end
  endfunction

  wire [MANT_W-1:0] ki_mant = ki_ref[MANT_W-1:0];

  // magnitude limit of the steady bias, operand known to be non-negative
  wire bss_over = (tmp_reg[W-1:47] != {(W - 47) {1'b0}});

  // arithmetic requests of each step
  always @* begin
    math_start = !issued_reg;
    math_kind  = KIND_ALU;
    math_op    = OP_ADD;
    math_a     = tmp_reg;
    math_b     = {W{1'b0}};
    math_shift = 7'd0;
    case (st_reg)
      ST_BSS_DP: begin
        math_kind = KIND_DRIFT;
        math_a    = sext(drift);
      end
      ST_BSS_ABS, ST_BSS_NEG: begin
        math_start = !issued_reg && (tmp_reg[W-1] || (st_reg == ST_BSS_NEG));
        math_op    = OP_SUB;
        math_a     = {W{1'b0}};
        math_b     = tmp_reg;
      end
      ST_BSS_DIV: begin
        math_kind = KIND_DIV;
        math_a    = tmp_reg << ki_ref[31:27];
        math_b    = {{(W - MANT_W) {1'b0}}, ki_mag_reg};
      end
      ST_BSS_RND: begin
        math_op    = OP_RND;
        math_shift = 7'd8;
      end
      ST_TR_GOLD: begin
        math_kind = KIND_GAIN;
        math_a    = {{(W - `MW_GAIN_W) {1'b0}}, entry_reg ? kp_ref : kpeff};
        math_b    = sext(x_reg);
      end
      ST_TR_GNEW: begin
        math_kind = KIND_GAIN;
        math_a    = {{(W - `MW_GAIN_W) {1'b0}}, kpeff_new};
        math_b    = sext(x_reg);
      end
      ST_TR_SUB: begin
        math_op = OP_SUB;
        math_a  = sext(gm_keep_reg);
        math_b  = sext(gm_x_reg);
      end
      ST_TR_ADD: begin
        math_a = entry_reg ? sext(iref) : sext(integ);
        math_b = tmp_reg;
      end
      default: begin
        math_start = 1'b0;
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      st_reg      <= ST_IDLE;
      issued_reg  <= 1'b0;
      tmp_reg     <= {W{1'b0}};
      x_reg       <= {`MW_BIAS_W{1'b0}};
      gm_keep_reg <= {`MW_BIAS_W{1'b0}};
      gm_x_reg    <= {`MW_BIAS_W{1'b0}};
      neg_reg     <= 1'b0;
      entry_reg   <= 1'b0;
      ki_mag_reg  <= {MANT_W{1'b0}};
    end else begin
      if (math_done) begin
        issued_reg <= 1'b0;
      end else if (math_start) begin
        issued_reg <= 1'b1;
      end

      case (st_reg)
        // gain transition, at holdover entry with the steady bias of the reference loop
        ST_IDLE: begin
          if (start) begin
            entry_reg  <= hold_new && !hold;
            ki_mag_reg <= ki_mant[MANT_W-1] ? (~ki_mant + 1'b1) : ki_mant;
            if (hold_new && !hold) begin
              if (ki_mant == {MANT_W{1'b0}}) begin
                x_reg  <= {`MW_BIAS_W{1'b0}};
                st_reg <= ST_TR_GOLD;
              end else begin
                st_reg <= ST_BSS_DP;
              end
            end else if (kpeff_new != kpeff) begin
              x_reg  <= blast;
              st_reg <= ST_TR_GOLD;
            end else begin
              st_reg <= ST_DONE;
            end
          end
        end

        ST_BSS_DP: begin
          if (math_done) begin
            tmp_reg <= math_result;
            st_reg  <= ST_BSS_ABS;
          end
        end

        ST_BSS_ABS: begin
          if (!issued_reg) begin
            neg_reg <= tmp_reg[W-1] ^ ki_mant[MANT_W-1];
          end
          if (!tmp_reg[W-1] && !issued_reg) begin
            st_reg <= ST_BSS_DIV;
          end else if (math_done) begin
            tmp_reg <= math_result;
            st_reg  <= ST_BSS_DIV;
          end
        end

        ST_BSS_DIV: begin
          if (math_done) begin
            tmp_reg <= math_result;
            st_reg  <= ST_BSS_RND;
          end
        end

        ST_BSS_RND: begin
          if (math_done) begin
            tmp_reg <= math_result;
            st_reg  <= ST_BSS_SAT;
          end
        end

        ST_BSS_SAT: begin
          if (bss_over) begin
            tmp_reg <= BSS_MAX;
          end
          st_reg <= neg_reg ? ST_BSS_NEG : ST_TR_GOLD;
          if (!neg_reg) begin
            x_reg <= bss_over ? BSS_MAX[63:0] : tmp_reg[63:0];
          end
        end

        ST_BSS_NEG: begin
          if (math_done) begin
            x_reg  <= math_result[63:0];
            st_reg <= ST_TR_GOLD;
          end
        end

        ST_TR_GOLD: begin
          if (math_done) begin
            gm_keep_reg <= math_result[63:0];
            st_reg      <= ST_TR_GNEW;
          end
        end

        ST_TR_GNEW: begin
          if (math_done) begin
            gm_x_reg <= math_result[63:0];
            st_reg   <= ST_TR_SUB;
          end
        end

        ST_TR_SUB: begin
          if (math_done) begin
            tmp_reg <= math_result;
            st_reg  <= ST_TR_ADD;
          end
        end

        ST_TR_ADD: begin
          if (math_done) begin
            tmp_reg <= math_result;
            st_reg  <= ST_TR_BOUND;
          end
        end

        // the bounded integrator is written by the owner of the loop state
        ST_TR_BOUND: begin
          st_reg <= ST_DONE;
        end

        default: begin
          st_reg <= ST_IDLE;
        end
      endcase
    end
  end

  assign done        = (st_reg == ST_DONE);
  assign value       = tmp_reg;
  assign integ_write = (st_reg == ST_TR_BOUND);

endmodule
