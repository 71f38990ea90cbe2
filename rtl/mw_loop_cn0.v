`include "mw_defs.vh"

module mw_loop_cn0 #(
    parameter STATE_W = 144
) (
    input wire clk,

    input wire [`MW_LSTEP_W-1:0] step,
    input wire                   start,
    input wire                   seed,
    input wire                   restart,

    input  wire [STATE_W-1:0] state_in,
    output wire [STATE_W-1:0] state_out,

    input wire [2:0] cn0_win,

    input wire signed [10:0] cn0_i,
    input wire signed [10:0] cn0_q,
    input wire        [ 4:0] ms,
    input wire        [ 4:0] block_last,
    input wire               declared,
    input wire               lock_declared,
    input wire        [31:0] product,
    input wire        [47:0] quot,

    output wire signed [         10:0] cn0_q_held,
    output wire signed [         16:0] si,
    output wire signed [         16:0] sq,
    output wire        [         31:0] est_num,
    output wire        [         31:0] est_den,
    output wire        [`MW_CN0_W-1:0] cn0
);

  localparam COUNT_W = 8;
  localparam BLK_W = 17;
  localparam WIDE_W = 27;
  localparam NB_W = 31;
  localparam WB_W = 27;
  localparam CN0_W = `MW_CN0_W;
  localparam CN0_IN_W = 11;
  localparam QUOT_W = 48;
  localparam FIELDS_W = 2 * BLK_W + WIDE_W + 1 + COUNT_W + NB_W + WB_W + CN0_W;

  generate
    if (STATE_W != FIELDS_W) begin : g_state_width
      // a state width that does not match the fields stops elaboration on purpose
      mw_loop_cn0_state_width_mismatch u_mismatch ();
    end
  endgenerate

  // stored state as read
  wire [BLK_W-1:0] in_si;
  wire [BLK_W-1:0] in_sq;
  wire [WIDE_W-1:0] in_w;
  wire in_blk_ok;
  wire [COUNT_W-1:0] in_nblk;
  wire [NB_W-1:0] in_nb;
  wire [WB_W-1:0] in_wb;
  wire [CN0_W-1:0] in_cn0;

  assign {in_si, in_sq, in_w, in_blk_ok, in_nblk, in_nb, in_wb, in_cn0} = state_in;

  // block sums, window sums and the estimate
  reg signed [BLK_W-1:0] si_reg;
  reg signed [BLK_W-1:0] sq_reg;
  reg [WIDE_W-1:0] w_reg;
  reg blk_ok_reg;
  reg [COUNT_W-1:0] nblk_reg;
  reg [NB_W-1:0] nb_reg;
  reg [WB_W-1:0] wb_reg;
  reg [CN0_W-1:0] cn0_reg;

  // steps of this dump
  reg signed [CN0_IN_W-1:0] cn0_q_reg;
  reg block_end_reg;
  reg block_used_reg;
  reg estimate_reg;
  reg [31:0] square_reg;
  reg [NB_W-1:0] square_shift_reg;
  reg [WB_W-1:0] w_shift_reg;
  reg signed [31:0] est_num_reg;
  reg signed [33:0] est_den_reg;
  reg [31:0] wb20_reg;
  reg [5:0] cn0_pos_reg;
  reg [4:0] cn0_mant_reg;
  reg cn0_zero_reg;

  wire signed [11:0] table_exponent;
  wire [4:0] table_mantissa;

  mw_cn0_table u_table (
      .position      (cn0_pos_reg),
      .mantissa      (cn0_mant_reg),
      .exponent_value(table_exponent),
      .mantissa_value(table_mantissa)
  );

  // C/N0 quotient to table index
  reg [5:0] lead_pos;
  integer lead_index;
  always @(*) begin
    lead_pos = 6'd0;
    for (lead_index = 0; lead_index < 47; lead_index = lead_index + 1) begin
      if (quot[lead_index]) lead_pos = lead_index[5:0];
    end
  end
  wire [46:0] lead_aligned = quot[46:0] << (6'd46 - lead_pos);
  wire signed [12:0] cn0_sum = table_exponent + $signed({8'd0, table_mantissa});
  wire [31:0] square_shifted = square_reg >> cn0_win;
  wire unused_cn0 = &{1'b0, lead_aligned[46], lead_aligned[40:0], square_shifted[31:NB_W]};
  wire est_num_pos = !est_num_reg[31] && (est_num_reg != 32'sd0);
  wire est_den_pos = !est_den_reg[33] && (est_den_reg != 34'sd0);

  always @(posedge clk) begin
    case (step)
      `MW_LSTEP_IDLE: begin
        if (start) begin
          estimate_reg <= 1'b0;
          si_reg <= seed ? {BLK_W{1'b0}} : in_si;
          sq_reg <= seed ? {BLK_W{1'b0}} : in_sq;
          w_reg <= seed ? {WIDE_W{1'b0}} : in_w;
          blk_ok_reg <= seed || (in_blk_ok && !restart);
          nblk_reg <= seed ? {COUNT_W{1'b0}} : in_nblk;
          nb_reg <= seed ? {NB_W{1'b0}} : in_nb;
          wb_reg <= seed ? {WB_W{1'b0}} : in_wb;
          cn0_reg <= seed ? {CN0_W{1'b0}} : in_cn0;
        end
      end

      // prompt sums and powers
      `MW_LSTEP_CN0_IN: begin
        cn0_q_reg <= cn0_q;
        si_reg <= si_reg + {{(BLK_W - CN0_IN_W) {cn0_i[CN0_IN_W-1]}}, cn0_i};
        sq_reg <= sq_reg + {{(BLK_W - CN0_IN_W) {cn0_q[CN0_IN_W-1]}}, cn0_q};
      end
      `MW_LSTEP_LOCK_COUNT: w_reg <= w_reg + product[WIDE_W-1:0];
      `MW_LSTEP_CN0_QQ: w_reg <= w_reg + product[WIDE_W-1:0];

      // blocks and window
      `MW_LSTEP_BLOCK_SI:   block_end_reg <= (ms == block_last);
      `MW_LSTEP_BLOCK_TAKE: square_reg <= product;
      `MW_LSTEP_BLOCK_SUM:  square_reg <= square_reg + product;
      `MW_LSTEP_BLOCK_END: begin
        block_used_reg <= block_end_reg && blk_ok_reg;
        square_shift_reg <= square_shifted[NB_W-1:0];
        w_shift_reg <= w_reg[WB_W-1:0] >> cn0_win;
        estimate_reg <= block_end_reg && blk_ok_reg && ((nblk_reg + 1'b1) >= (8'd1 << cn0_win));
        if (block_end_reg || declared || lock_declared) begin
          si_reg <= {BLK_W{1'b0}};
          sq_reg <= {BLK_W{1'b0}};
          w_reg  <= {WIDE_W{1'b0}};
        end
        if (declared || lock_declared) blk_ok_reg <= 1'b0;
        else if (block_end_reg) blk_ok_reg <= 1'b1;
      end
      `MW_LSTEP_EST_NUM: begin
        if (block_used_reg) begin
          nb_reg   <= nb_reg + square_shift_reg;
          wb_reg   <= wb_reg + w_shift_reg;
          nblk_reg <= nblk_reg + 1'b1;
        end
      end
      `MW_LSTEP_EST_DEN: begin
        est_num_reg <= $signed({1'b0, nb_reg}) - $signed({5'd0, wb_reg});
        wb20_reg <= {1'b0, wb_reg, 4'd0} + {3'd0, wb_reg, 2'd0};
      end

      // the aiding division runs for many clocks here, so the denominator is ready before the
      // C/N0 division takes it
      `MW_LSTEP_WAIT_AID: est_den_reg <= $signed({2'b00, wb20_reg}) - $signed({3'd0, nb_reg});
      `MW_LSTEP_WORD_SUM: begin
        // the window restarts at the hand-off, so no estimate after it holds the pull-in
        if (estimate_reg || lock_declared) begin
          nb_reg   <= {NB_W{1'b0}};
          wb_reg   <= {WB_W{1'b0}};
          nblk_reg <= {COUNT_W{1'b0}};
        end
      end

      // estimate
      `MW_LSTEP_WAIT_CN0: begin
        if (estimate_reg) begin
          if (!est_num_pos) cn0_reg <= {CN0_W{1'b0}};
          else if (!est_den_pos) cn0_reg <= {CN0_W{1'b1}};
        end
        cn0_pos_reg  <= lead_pos;
        cn0_mant_reg <= lead_aligned[45:41];
        cn0_zero_reg <= (quot == {QUOT_W{1'b0}});
      end
      `MW_LSTEP_CN0_TABLE: begin
        if (estimate_reg && est_num_pos && est_den_pos) begin
          if (cn0_zero_reg || cn0_sum[12]) cn0_reg <= {CN0_W{1'b0}};
          else cn0_reg <= {{(CN0_W - 12) {1'b0}}, cn0_sum[11:0]};
        end
      end
      default: ;
    endcase
  end

  assign state_out = {si_reg, sq_reg, w_reg, blk_ok_reg, nblk_reg, nb_reg, wb_reg, cn0_reg};
  assign cn0_q_held = cn0_q_reg;
  assign si = si_reg;
  assign sq = sq_reg;
  assign est_num = est_num_reg;
  assign est_den = est_den_reg[31:0];
  assign cn0 = cn0_reg;

endmodule
