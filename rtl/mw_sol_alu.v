module mw_sol_alu (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        start,
    input  wire [ 1:0] op,
    input  wire [95:0] a,
    input  wire [95:0] b,
    input  wire [ 6:0] shift,
    output wire        done,
    output wire [95:0] result
);

  localparam OP_ADD = 2'd0;
  localparam OP_SUB = 2'd1;
  localparam OP_MUL = 2'd2;

  localparam ST_IDLE = 2'd0;
  localparam ST_LIMB = 2'd1;
  localparam ST_MUL = 2'd2;
  localparam ST_SHIFT = 2'd3;

  reg  [ 1:0] state_reg;
  reg  [ 1:0] limb_reg;
  reg         done_reg;
  reg         carry_reg;
  reg  [95:0] a_reg;
  reg  [95:0] b_reg;
  reg  [ 6:0] shift_reg;
  reg  [95:0] result_reg;
  reg  [65:0] product_reg;

  // one limb per clock
  wire [32:0] limb = {1'b0, a_reg[31:0]} + {1'b0, b_reg[31:0]} + {32'd0, carry_reg};

  // product of the low 33 bits, registered before it is stored
  wire [65:0] product = $signed(a_reg[32:0]) * $signed(b_reg[32:0]);

  // rounding shift
  wire [95:0] shifted = $signed(a_reg) >>> shift_reg;
  wire [95:0] below_mask = ({96{1'b1}} << shift_reg);
  wire [95:0] half_bit = {95'd0, 1'b1} << (shift_reg - 7'd1);
  wire        round_bit = |(a_reg & half_bit);
  wire        sticky = |(a_reg & ~below_mask & ~half_bit);
  wire        round_up = (shift_reg != 7'd0) && round_bit && (!a_reg[95] || sticky);

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg   <= ST_IDLE;
      limb_reg    <= 2'd0;
      done_reg    <= 1'b0;
      carry_reg   <= 1'b0;
      a_reg       <= 96'd0;
      b_reg       <= 96'd0;
      shift_reg   <= 7'd0;
      result_reg  <= 96'd0;
      product_reg <= 66'd0;
    end else begin
      done_reg <= 1'b0;
      case (state_reg)
        ST_IDLE: begin
          if (start) begin
            a_reg     <= a;
            shift_reg <= shift;
            limb_reg  <= 2'd0;
            case (op)
              OP_ADD: begin
                b_reg     <= b;
                carry_reg <= 1'b0;
                state_reg <= ST_LIMB;
              end
              OP_SUB: begin
                b_reg     <= ~b;
                carry_reg <= 1'b1;
                state_reg <= ST_LIMB;
              end
              OP_MUL: begin
                b_reg     <= b;
                state_reg <= ST_MUL;
              end
              // rounding shift
              default: begin
                b_reg     <= 96'd0;
                state_reg <= ST_SHIFT;
              end
            endcase
          end
        end

        ST_SHIFT: begin
          a_reg     <= shifted;
          carry_reg <= round_up;
          state_reg <= ST_LIMB;
        end

        ST_MUL: begin
          limb_reg <= limb_reg + 2'd1;
          case (limb_reg)
            2'd0: begin
              product_reg <= product;
            end
            2'd1: begin
              result_reg[31:0] <= product_reg[31:0];
            end
            default: begin
              result_reg[95:32] <= {{30{product_reg[65]}}, product_reg[65:32]};
              done_reg          <= 1'b1;
              state_reg         <= ST_IDLE;
            end
          endcase
        end

        default: begin
          result_reg <= {limb[31:0], result_reg[95:32]};
          carry_reg  <= limb[32];
          a_reg      <= {32'd0, a_reg[95:32]};
          b_reg      <= {32'd0, b_reg[95:32]};
          limb_reg   <= limb_reg + 2'd1;
          if (limb_reg == 2'd2) begin
            done_reg  <= 1'b1;
            state_reg <= ST_IDLE;
          end
        end
      endcase
    end
  end

  assign done   = done_reg;
  assign result = result_reg;

endmodule
