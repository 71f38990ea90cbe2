`include "mw_defs.vh"

module mw_disc_aid (
    input wire clk,
    input wire rst_n,

    input wire [`MW_GAIN_W-1:0] cfg_aid_gain,
    input wire [ `MW_DAC_W-1:0] cfg_aid_ref,

    input wire                 spi_frame_start,
    input wire [`MW_DAC_W-1:0] spi_frame_word,
    input wire                 spi_frame_done,

    output wire                     aid_valid,
    output wire [    `MW_NCO_W-1:0] carr_aid,
    output wire [    `MW_NCO_W-1:0] code_aid,
    output wire [`MW_AID_REM_W-1:0] code_aid_rem,
    output wire [    `MW_DAC_W-1:0] sent_word
);

  localparam PROD_W = `MW_GAIN_W + `MW_DAC_W + 1;
  localparam ROUND_W = PROD_W - 16;
  localparam [`MW_AID_REM_W-1:0] AID_DIV = `MW_AID_DIV;

  localparam ST_IDLE = 4'd0;
  localparam ST_DIFF = 4'd1;
  localparam ST_MUL = 4'd2;
  localparam ST_ROUND = 4'd3;
  localparam ST_CLAMP = 4'd4;
  localparam ST_ABS = 4'd5;
  localparam ST_START = 4'd6;
  localparam ST_DIV = 4'd7;
  localparam ST_FIX = 4'd8;
  localparam ST_NEG = 4'd9;

  reg  [              3:0] state_reg;
  reg  [   `MW_GAIN_W-1:0] gain_reg;
  reg  [    `MW_DAC_W-1:0] word_reg;
  reg  [      `MW_DAC_W:0] diff_reg;
  reg  [       PROD_W-1:0] product_reg;
  reg  [      ROUND_W-1:0] rounded_reg;
  reg  [    `MW_NCO_W-1:0] carr_next_reg;
  reg  [    `MW_NCO_W-1:0] mag_reg;
  reg  [    `MW_NCO_W-1:0] code_next_reg;
  reg  [`MW_AID_REM_W-1:0] rem_next_reg;
  reg  [    `MW_NCO_W-1:0] carr_reg;
  reg  [    `MW_NCO_W-1:0] code_reg;
  reg  [`MW_AID_REM_W-1:0] rem_reg;
  reg  [    `MW_NCO_W-1:0] neg_quot_reg;
  reg  [`MW_AID_REM_W-1:0] neg_rem_reg;

  wire                     div_start = (state_reg == ST_START);
  // the divider is only started from ST_START, so its busy flag is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire                     div_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                     div_done;
  wire [    `MW_NCO_W-1:0] div_quot;
  wire [`MW_AID_REM_W-1:0] div_rem;

  mw_div_iter #(
      .NUM_W(`MW_NCO_W),
      .DEN_W(`MW_AID_REM_W)
  ) u_div (
      .clk  (clk),
      .rst_n(rst_n),
      .start(div_start),
      .numer(mag_reg),
      .denom(AID_DIV),
      .busy (div_busy),
      .done (div_done),
      .quot (div_quot),
      .rem  (div_rem)
  );

  // product, then rounded by adding one half, less one for a negative product
  wire [PROD_W-1:0] product = $signed(gain_reg) * $signed(diff_reg);
  wire [PROD_W-1:0] round_half = {
    {(PROD_W - 16) {1'b0}}, (product_reg[PROD_W-1] ? 16'h7fff : 16'h8000)
  };
  // the low 16 bits of the rounded sum drop below the result
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PROD_W-1:0] round_sum = product_reg + round_half;
  /* verilator lint_on UNUSEDSIGNAL */

  wire round_fits = (rounded_reg[ROUND_W-1:31] == {(ROUND_W - 31) {rounded_reg[31]}});
  wire [`MW_NCO_W-1:0] carr_clamped = round_fits ? rounded_reg[31:0] :
      (rounded_reg[ROUND_W-1] ? 32'h8000_0000 : 32'h7fff_ffff);

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg     <= ST_IDLE;
      gain_reg      <= {`MW_GAIN_W{1'b0}};
      word_reg      <= {`MW_DAC_W{1'b0}};
      diff_reg      <= {(`MW_DAC_W + 1) {1'b0}};
      product_reg   <= {PROD_W{1'b0}};
      rounded_reg   <= {ROUND_W{1'b0}};
      carr_next_reg <= {`MW_NCO_W{1'b0}};
      mag_reg       <= {`MW_NCO_W{1'b0}};
      code_next_reg <= {`MW_NCO_W{1'b0}};
      rem_next_reg  <= {`MW_AID_REM_W{1'b0}};
      carr_reg      <= {`MW_NCO_W{1'b0}};
      code_reg      <= {`MW_NCO_W{1'b0}};
      rem_reg       <= {`MW_AID_REM_W{1'b0}};
      neg_quot_reg  <= {`MW_NCO_W{1'b0}};
      neg_rem_reg   <= {`MW_AID_REM_W{1'b0}};
    end else begin
      if (spi_frame_start) begin
        word_reg  <= spi_frame_word;
        state_reg <= ST_DIFF;
      end else begin
        case (state_reg)
          ST_DIFF: begin
            diff_reg  <= {1'b0, word_reg} - {1'b0, cfg_aid_ref};
            gain_reg  <= cfg_aid_gain;
            state_reg <= ST_MUL;
          end

          ST_MUL: begin
            product_reg <= product;
            state_reg   <= ST_ROUND;
          end

          ST_ROUND: begin
            rounded_reg <= round_sum[PROD_W-1:16];
            state_reg   <= ST_CLAMP;
          end

          ST_CLAMP: begin
            carr_next_reg <= carr_clamped;
            state_reg     <= ST_ABS;
          end

          ST_ABS: begin
            mag_reg   <= carr_next_reg[31] ? (~carr_next_reg + 32'd1) : carr_next_reg;
            state_reg <= ST_START;
          end

          ST_START: begin
            state_reg <= ST_DIV;
          end

          ST_DIV: begin
            if (div_done) begin
              state_reg <= ST_NEG;
            end
          end

          ST_NEG: begin
            neg_quot_reg <= ~div_quot + 32'd1;
            neg_rem_reg  <= AID_DIV - div_rem;
            state_reg    <= ST_FIX;
          end

          ST_FIX: begin
            // floor division: a negative value with a remainder steps one further down
            if (!carr_next_reg[31]) begin
              code_next_reg <= div_quot;
              rem_next_reg  <= div_rem;
            end else if (div_rem == {`MW_AID_REM_W{1'b0}}) begin
              code_next_reg <= neg_quot_reg;
              rem_next_reg  <= {`MW_AID_REM_W{1'b0}};
            end else begin
              code_next_reg <= ~div_quot;
              rem_next_reg  <= neg_rem_reg;
            end
            state_reg <= ST_IDLE;
          end

          default: begin
            state_reg <= ST_IDLE;
          end
        endcase
      end

      if (spi_frame_done) begin
        carr_reg <= carr_next_reg;
        code_reg <= code_next_reg;
        rem_reg  <= rem_next_reg;
      end
    end
  end

  assign aid_valid    = spi_frame_done;
  assign carr_aid     = spi_frame_done ? carr_next_reg : carr_reg;
  assign code_aid     = spi_frame_done ? code_next_reg : code_reg;
  assign code_aid_rem = spi_frame_done ? rem_next_reg : rem_reg;
  assign sent_word    = word_reg;

endmodule
