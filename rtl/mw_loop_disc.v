`include "mw_defs.vh"

module mw_loop_disc (
    input wire clk,

    input wire [`MW_LSTEP_W-1:0] step,
    input wire                   wide,
    input wire                   cordic_busy,
    input wire                   div_busy,

    input wire signed [20:0] angle,
    input wire        [23:0] magnitude,
    input wire signed [37:0] product,
    input wire        [16:0] ratio,

    output wire        [24:0] el_sum,
    output wire        [24:0] el_abs,
    output wire signed [21:0] cross_norm,
    output wire signed [21:0] dot_norm,
    output wire signed [20:0] ep,
    output wire signed [20:0] ef_now,
    output wire signed [20:0] ef,
    output wire signed [20:0] ef_four,
    output wire signed [17:0] d
);

  localparam ANGLE_W = 21;
  localparam MAG_W = 24;
  localparam CORDIC_IN_W = 22;
  localparam XPROD_W = 38;
  localparam XLO_W = 19;
  localparam D_W = 18;
  localparam signed [ANGLE_W-1:0] HALF_CYCLE = `MW_FLL_HALF_CYCLE;

  // envelopes and the DLL ratio
  reg [MAG_W-1:0] early_reg;
  reg [MAG_W-1:0] late_reg;
  reg [MAG_W:0] el_sum_reg;
  reg signed [MAG_W:0] el_diff_reg;
  reg [MAG_W:0] el_abs_reg;
  reg el_neg_reg;
  reg signed [D_W-1:0] d_reg;

  // cross and dot of successive prompts
  reg signed [XPROD_W-1:0] prod_a_reg;
  reg signed [XPROD_W-1:0] prod_b_reg;
  reg signed [XPROD_W-1:0] prod_c_reg;
  reg signed [XPROD_W-1:0] prod_d_reg;
  reg signed [XPROD_W-1:0] cross_reg;
  reg signed [XPROD_W-1:0] dot_reg;
  reg cross_borrow_reg;
  reg dot_carry_reg;
  reg signed [CORDIC_IN_W-1:0] cross_norm_reg;
  reg signed [CORDIC_IN_W-1:0] dot_norm_reg;

  // phase and frequency errors
  reg signed [ANGLE_W-1:0] ep_reg;
  reg signed [ANGLE_W-1:0] ef_reg;
  reg signed [ANGLE_W-1:0] ef_four_reg;

  // cross and dot, low limb
  wire [XLO_W:0] cross_lo = {1'b0, prod_a_reg[XLO_W-1:0]} - {1'b0, prod_b_reg[XLO_W-1:0]};
  wire [XLO_W:0] dot_lo = {1'b0, prod_c_reg[XLO_W-1:0]} + {1'b0, prod_d_reg[XLO_W-1:0]};

  // four-quadrant frequency error, which drives the FLL only while it is wide
  wire dot_negative = dot_norm_reg[CORDIC_IN_W-1];
  wire signed [ANGLE_W-1:0] angle_folded = angle[ANGLE_W-1] ? angle + HALF_CYCLE
      : angle - HALF_CYCLE;
  wire signed [ANGLE_W-1:0] angle_four = dot_negative ? angle_folded : angle;
  assign ef_now = wide ? angle_four : angle;

  // smallest shift that brings cross and dot into the CORDIC input
  reg [3:0] norm_shift;
  integer shift_index;
  always @(*) begin
    norm_shift = 4'd15;
    for (shift_index = 15; shift_index >= 0; shift_index = shift_index - 1) begin
      if (fits_cordic(cross_reg, shift_index) && fits_cordic(dot_reg, shift_index)) begin
        norm_shift = shift_index[3:0];
      end
    end
  end
  wire signed [XPROD_W-1:0] cross_shifted = cross_reg >>> norm_shift;
  wire signed [XPROD_W-1:0] dot_shifted = dot_reg >>> norm_shift;
  wire unused_shifted = &{1'b0, cross_shifted[XPROD_W-1:CORDIC_IN_W],
                          dot_shifted[XPROD_W-1:CORDIC_IN_W]};

  always @(posedge clk) begin
    case (step)
      // envelopes and the DLL ratio
      `MW_LSTEP_WAIT_E: if (!cordic_busy) early_reg <= magnitude;
      `MW_LSTEP_WAIT_L: if (!cordic_busy) late_reg <= magnitude;
      `MW_LSTEP_ENVELOPE: begin
        el_sum_reg  <= {1'b0, early_reg} + {1'b0, late_reg};
        el_diff_reg <= $signed({1'b0, early_reg}) - $signed({1'b0, late_reg});
      end
      `MW_LSTEP_ABS: begin
        el_abs_reg <= el_diff_reg[MAG_W] ? -el_diff_reg : el_diff_reg;
        el_neg_reg <= el_diff_reg[MAG_W];
      end

      // cross and dot of successive prompts
      `MW_LSTEP_DIV_DLL: prod_a_reg <= product;
      `MW_LSTEP_TAKE_B:  prod_b_reg <= product;
      `MW_LSTEP_TAKE_C:  prod_c_reg <= product;
      `MW_LSTEP_TAKE_D:  prod_d_reg <= product;
      `MW_LSTEP_CROSS_LO: begin
        cross_reg[XLO_W-1:0] <= cross_lo[XLO_W-1:0];
        cross_borrow_reg <= cross_lo[XLO_W];
        dot_reg[XLO_W-1:0] <= dot_lo[XLO_W-1:0];
        dot_carry_reg <= dot_lo[XLO_W];
      end
      `MW_LSTEP_CROSS_HI: begin
        cross_reg[XPROD_W-1:XLO_W] <= prod_a_reg[XPROD_W-1:XLO_W] - prod_b_reg[XPROD_W-1:XLO_W]
            - {{(XPROD_W - XLO_W - 1) {1'b0}}, cross_borrow_reg};
        dot_reg[XPROD_W-1:XLO_W] <= prod_c_reg[XPROD_W-1:XLO_W] + prod_d_reg[XPROD_W-1:XLO_W]
            + {{(XPROD_W - XLO_W - 1) {1'b0}}, dot_carry_reg};
      end
      `MW_LSTEP_NORM: begin
        cross_norm_reg <= cross_shifted[CORDIC_IN_W-1:0];
        dot_norm_reg   <= dot_shifted[CORDIC_IN_W-1:0];
      end

      // phase and frequency errors
      `MW_LSTEP_WAIT_P: if (!cordic_busy) ep_reg <= angle;
      `MW_LSTEP_WAIT_F: begin
        if (!cordic_busy) begin
          ef_reg <= ef_now;
          ef_four_reg <= angle_four;
        end
      end

      // DLL discriminator
      `MW_LSTEP_WAIT_DLL: begin
        if (!div_busy) begin
          if (el_sum_reg == {(MAG_W + 1) {1'b0}}) d_reg <= {D_W{1'b0}};
          else if (el_neg_reg) d_reg <= -$signed({1'b0, ratio});
          else d_reg <= $signed({1'b0, ratio});
        end
      end
      default: ;
    endcase
  end

  assign el_sum = el_sum_reg;
  assign el_abs = el_abs_reg;
  assign cross_norm = cross_norm_reg;
  assign dot_norm = dot_norm_reg;
  assign ep = ep_reg;
  assign ef = ef_reg;
  assign ef_four = ef_four_reg;
  assign d = d_reg;

  function fits_cordic;
    input signed [XPROD_W-1:0] value;
    input integer shift;
    reg signed [XPROD_W-1:0] upper;
    begin
      upper = value >>> (CORDIC_IN_W - 1 + shift);
      fits_cordic = (upper == {XPROD_W{1'b0}}) || (upper == {XPROD_W{1'b1}});
    end
  endfunction

endmodule
