`include "mw_defs.vh"

module mw_acq_prop (
    input wire clk,
    input wire rst_n,

    input wire                       start,
    input wire [`MW_ACQ_PHASE_W-1:0] k,
    input wire [`MW_ACQ_COUNT_W-1:0] m,
    input wire [      `MW_NCO_W-1:0] dopp,
    input wire [      `MW_NCO_W-1:0] if_word,
    input wire [      `MW_NCO_W-1:0] carr_aid,
    input wire [      `MW_NCO_W-1:0] code_aid,
    input wire [     `MW_TICK_W-1:0] start_tick,

    output wire                       done,
    output wire [     `MW_CHIP_W-1:0] chip,
    output wire [               31:0] frac,
    output wire [`MW_ACQ_PHASE_W-1:0] half,
    output wire [      `MW_NCO_W-1:0] code_dopp,
    output wire [      `MW_NCO_W-1:0] carr_word,
    output wire [      `MW_NCO_W-1:0] code_word,
    output wire [     `MW_TICK_W-1:0] tx_tick
);

  localparam PW = `MW_ACQ_PHASE_W;
  localparam CHW = `MW_CHIP_W;
  localparam TW = `MW_TICK_W;
  localparam TX_W = CHW + 7;
  localparam [31:0] CODE_RECIP = `MW_ACQ_CODE_RECIP;
  localparam [31:0] CODE_NOMINAL = `MW_ACQ_CODE_NOMINAL;
  localparam [CHW:0] CHIP_MOD = `MW_CHIPS_PER_CODE;
  localparam [TX_W-1:0] TICKS_PER_CHIP = `MW_TICKS_PER_CHIP;

  // steps; the product runs twice, for cd(D) and for the phase
  localparam [4:0] S_IDLE = 5'd0;
  localparam [4:0] S_MUL0 = 5'd1;
  localparam [4:0] S_MUL1 = 5'd2;
  localparam [4:0] S_MUL2 = 5'd3;
  localparam [4:0] S_MUL3 = 5'd4;
  localparam [4:0] S_MUL4 = 5'd5;
  localparam [4:0] S_MUL5 = 5'd6;
  localparam [4:0] S_MUL6 = 5'd7;
  localparam [4:0] S_CD0 = 5'd8;
  localparam [4:0] S_CD1 = 5'd9;
  localparam [4:0] S_CD2 = 5'd10;
  localparam [4:0] S_PH0 = 5'd11;
  localparam [4:0] S_PH1 = 5'd12;
  localparam [4:0] S_PH2 = 5'd13;
  localparam [4:0] S_PH3 = 5'd14;
  localparam [4:0] S_PH4 = 5'd15;
  localparam [4:0] S_PH5 = 5'd16;

  reg  [     4:0] step_reg;
  reg             pass_reg;
  reg             done_reg;

  // operands
  reg  [  PW-1:0] k_reg;
  reg  [    31:0] m_reg;
  reg  [    31:0] dopp_reg;
  reg  [    31:0] if_reg;
  reg  [    31:0] carr_aid_reg;
  reg  [    31:0] code_aid_reg;
  reg  [  TW-1:0] start_tick_reg;

  // product a * b + add * 2^31
  reg  [    31:0] a_reg;
  reg  [    31:0] b_reg;
  reg  [  PW-1:0] add_reg;
  reg  [    31:0] prod_reg;
  reg  [    32:0] lo_reg;
  reg  [    32:0] mid_reg;
  reg  [    31:0] hi_reg;
  reg  [     1:0] carry_reg;

  // words and phase
  reg  [    31:0] cd_reg;
  reg  [    31:0] word_reg;
  reg  [    31:0] carr_reg;
  reg  [    31:0] code_reg;
  reg  [    31:0] frac_reg;
  reg             round_carry_reg;
  reg  [    31:0] round_hi_reg;
  reg             round_half_reg;
  reg  [    11:0] digits_reg;
  reg  [    11:0] round_digits_reg;
  reg  [   CHW:0] fold_reg;
  reg  [   CHW:0] round_fold_reg;
  reg  [ CHW-1:0] chip_reg;
  reg  [  PW-1:0] half_reg;
  reg  [TX_W-1:0] chip_ticks_reg;
  reg  [    32:0] tx_lo_reg;
  reg  [  TW-1:0] tx_tick_reg;

  // one 16 x 16 multiplier, its operands chosen by the step
  wire            mul_a_hi = (step_reg == S_MUL2) || (step_reg == S_MUL3);
  wire            mul_b_hi = (step_reg == S_MUL1) || (step_reg == S_MUL3);
  wire [    15:0] mul_a = mul_a_hi ? a_reg[31:16] : a_reg[15:0];
  wire [    15:0] mul_b = mul_b_hi ? b_reg[31:16] : b_reg[15:0];
  wire [    31:0] mul = {16'd0, mul_a} * {16'd0, mul_b};

  // modulo 1,023 by 10-bit digits
  function [11:0] digit_sum;
    input [31:0] x;
    begin
      digit_sum = {2'b00, x[9:0]} + {2'b00, x[19:10]} + {2'b00, x[29:20]} + {10'd0, x[31:30]};
    end
  endfunction

  function [CHW:0] fold;
    input [11:0] s;
    begin
      fold = {1'b0, s[9:0]} + {9'd0, s[11:10]};
    end
  endfunction

  function [CHW-1:0] reduce;
    input [CHW:0] f;
    begin
      reduce = (f >= CHIP_MOD) ? f[CHW-1:0] - CHIP_MOD[CHW-1:0] : f[CHW-1:0];
    end
  endfunction

  // dopp is taken unsigned and corrected by R 2^32 when negative
  wire [31:0] cd_fix = dopp_reg[31] ? CODE_RECIP : 32'd0;

  always @(posedge clk) begin
    if (!rst_n) begin
      step_reg <= S_IDLE;
      pass_reg <= 1'b0;
      done_reg <= 1'b0;
    end else begin
      done_reg <= 1'b0;
      if (start) begin
        step_reg <= S_MUL0;
        pass_reg <= 1'b0;
      end else begin
        case (step_reg)
          S_IDLE:  step_reg <= S_IDLE;
          S_MUL6:  step_reg <= pass_reg ? S_PH0 : S_CD0;
          S_CD2: begin
            step_reg <= S_MUL0;
            pass_reg <= 1'b1;
          end
          S_PH5: begin
            step_reg <= S_IDLE;
            done_reg <= 1'b1;
          end
          default: step_reg <= step_reg + 5'd1;
        endcase
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      k_reg          <= k;
      m_reg          <= m;
      dopp_reg       <= dopp;
      if_reg         <= if_word;
      carr_aid_reg   <= carr_aid;
      code_aid_reg   <= code_aid;
      start_tick_reg <= start_tick;
      a_reg          <= dopp;
      b_reg          <= CODE_RECIP;
      add_reg        <= {{(PW - 1) {1'b0}}, 1'b1};
    end

    case (step_reg)
      // partial products and their column sums
      S_MUL0: prod_reg <= mul;
      S_MUL1: begin
        prod_reg <= mul;
        lo_reg   <= {1'b0, prod_reg} + {1'b0, add_reg[0], 31'd0};
      end
      S_MUL2: begin
        prod_reg <= mul;
        mid_reg  <= {1'b0, prod_reg};
      end
      S_MUL3: begin
        prod_reg <= mul;
        mid_reg  <= {1'b0, mid_reg[31:0]} + {1'b0, prod_reg};
      end
      S_MUL4: begin
        hi_reg    <= prod_reg;
        lo_reg    <= {1'b0, lo_reg[31:0]} + {1'b0, mid_reg[15:0], 16'd0};
        carry_reg <= {1'b0, lo_reg[32]};
      end
      S_MUL5: begin
        hi_reg    <= hi_reg + {15'd0, mid_reg[32:16]};
        carry_reg <= carry_reg + {1'b0, lo_reg[32]};
      end
      S_MUL6: hi_reg <= hi_reg + {{(32 - PW + 1) {1'b0}}, add_reg[PW-1:1]} + {30'd0, carry_reg};

      // code doppler and the handover words
      S_CD0: begin
        cd_reg   <= hi_reg - cd_fix;
        carr_reg <= if_reg + dopp_reg;
      end
      S_CD1: begin
        word_reg <= CODE_NOMINAL + cd_reg;
        carr_reg <= carr_reg - carr_aid_reg;
      end
      S_CD2: begin
        code_reg <= word_reg - code_aid_reg;
        a_reg    <= m_reg;
        b_reg    <= word_reg;
        add_reg  <= k_reg;
      end

      // chip, fraction and the nearest half-chip
      S_PH0: begin
        frac_reg        <= lo_reg[31:0];
        // ph + 2^30 changes only bit 31 and the carry into the high word
        round_carry_reg <= lo_reg[31] && lo_reg[30];
        round_half_reg  <= lo_reg[31] ^ lo_reg[30];
        digits_reg      <= digit_sum(hi_reg);
      end
      S_PH1: begin
        round_hi_reg <= hi_reg + {31'd0, round_carry_reg};
        fold_reg     <= fold(digits_reg);
      end
      S_PH2: begin
        chip_reg         <= reduce(fold_reg);
        round_digits_reg <= digit_sum(round_hi_reg);
      end
      S_PH3: begin
        round_fold_reg <= fold(round_digits_reg);
        chip_ticks_reg <= {{(TX_W - CHW) {1'b0}}, chip_reg} * TICKS_PER_CHIP;
      end
      S_PH4: begin
        half_reg  <= {reduce(round_fold_reg), round_half_reg};
        tx_lo_reg <= {1'b0, start_tick_reg[31:0]} - {{(33 - TX_W) {1'b0}}, chip_ticks_reg};
      end
      S_PH5:
      tx_tick_reg <= {
        start_tick_reg[TW-1:32] - {{(TW - 33) {1'b0}}, tx_lo_reg[32]}, tx_lo_reg[31:0]
      };
      default: ;
    endcase
  end

  assign done = done_reg;
  assign chip = chip_reg;
  assign frac = frac_reg;
  assign half = half_reg;
  assign code_dopp = cd_reg;
  assign carr_word = carr_reg;
  assign code_word = code_reg;
  assign tx_tick = tx_tick_reg;

endmodule
