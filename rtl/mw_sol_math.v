`include "mw_defs.vh"

module mw_sol_math (
    input wire clk,
    input wire rst_n,

    input  wire        start,
    input  wire [ 1:0] kind,
    input  wire [ 1:0] op,
    input  wire [95:0] a,
    input  wire [95:0] b,
    input  wire [ 6:0] shift,
    output wire        done,
    output wire [95:0] result,

    input wire [             31:0] ts,
    input wire [   `MW_TICK_W-1:0] tp,
    input wire [   `MW_CHIP_W-1:0] chip,
    input wire [    `MW_NCO_W-1:0] frac,
    input wire [             31:0] tx,
    input wire [`MW_PRED_C0_W-1:0] c0,
    input wire [`MW_PRED_C1_W-1:0] c1,
    input wire [`MW_PRED_C2_W-1:0] c2,
    input wire [   `MW_TICK_W-1:0] tref
);

  localparam W = 96;
  // |A| stays below 2^84 and the weight sum below 2^20, so the divider is cut to those widths
  localparam DIV_NUM_W = 84;
  localparam DIV_DEN_W = 20;

  localparam OP_ADD = 2'd0;
  localparam OP_SUB = 2'd1;
  localparam OP_MUL = 2'd2;
  localparam OP_RND = 2'd3;

  // request kinds
  localparam KIND_ALU = 2'd0;
  localparam KIND_RESID = 2'd1;
  localparam KIND_WMUL = 2'd2;
  localparam KIND_MEAN = 2'd3;

  // steps
  localparam ST_IDLE = 5'd0;
  localparam ST_ALU = 5'd1;
  localparam ST_N1 = 5'd2;
  localparam ST_N2 = 5'd3;
  localparam ST_MUL80 = 5'd4;
  localparam ST_PR = 5'd5;
  localparam ST_DT = 5'd6;
  localparam ST_CLAMP = 5'd7;
  localparam ST_M2 = 5'd8;
  localparam ST_RND32 = 5'd9;
  localparam ST_C1E = 5'd10;
  localparam ST_M1 = 5'd11;
  localparam ST_RND16 = 5'd12;
  localparam ST_RHO = 5'd13;
  localparam ST_RES = 5'd14;
  localparam ST_WM_LO = 5'd15;
  localparam ST_WM_HI = 5'd16;
  localparam ST_WM_PROD = 5'd17;
  localparam ST_MN_ABS = 5'd18;
  localparam ST_MN_DIV = 5'd19;
  localparam ST_MN_RND = 5'd20;
  localparam ST_MN_NEG = 5'd21;

  reg  [           4:0] step_reg;
  reg                   issued_reg;
  reg                   neg_reg;
  reg  [         W-1:0] tmp_reg;
  reg  [          31:0] count_reg;
  reg  [          31:0] dt_reg;
  reg  [`MW_BIAS_W-1:0] pr_reg;
  reg  [`MW_BIAS_W-1:0] hi_part_reg;

  // shared arithmetic
  reg                   alu_start;
  reg  [           1:0] alu_op;
  reg  [         W-1:0] alu_a;
  reg  [         W-1:0] alu_b;
  reg  [           6:0] alu_shift;
  wire                  alu_done;
  wire [         W-1:0] alu_result;

  reg                   div_start;
  wire                  div_done;
  wire [ DIV_NUM_W-1:0] div_quot;
  wire [ DIV_DEN_W-1:0] div_rem;

  // the divider is only started from an idle step, so its busy flag is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire                  div_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  mw_sol_alu u_alu (
      .clk   (clk),
      .rst_n (rst_n),
      .start (alu_start),
      .op    (alu_op),
      .a     (alu_a),
      .b     (alu_b),
      .shift (alu_shift),
      .done  (alu_done),
      .result(alu_result)
  );

  mw_div_iter #(
      .NUM_W(DIV_NUM_W),
      .DEN_W(DIV_DEN_W)
  ) u_div (
      .clk  (clk),
      .rst_n(rst_n),
      .start(div_start),
      .numer(tmp_reg[DIV_NUM_W-1:0]),
      .denom(b[DIV_DEN_W-1:0]),
      .busy (div_busy),
      .done (div_done),
      .quot (div_quot),
      .rem  (div_rem)
  );

  function [W-1:0] sext;
    input [`MW_BIAS_W-1:0] value;
    begin
      sext = {{(W - `MW_BIAS_W) {value[`MW_BIAS_W-1]}}, value};
    end
  endfunction

  // the first step of a request is taken in its start clock
  reg [4:0] first_step;
  always @* begin
    case (kind)
      KIND_RESID: first_step = ST_N1;
      KIND_WMUL:  first_step = ST_WM_LO;
      KIND_MEAN:  first_step = ST_MN_ABS;
      KIND_ALU:   first_step = ST_ALU;
      default:    first_step = ST_ALU;
    endcase
  end
  wire [4:0] step = (step_reg == ST_IDLE) ? (start ? first_step : ST_IDLE) : step_reg;

  // the mean's numerator is the request's own until its magnitude is taken
  wire [W-1:0] mean_value = (step_reg == ST_IDLE) ? a : tmp_reg;
  wire round_up = ({{(32 - DIV_DEN_W) {1'b0}}, div_rem, 1'b0} >= {1'b0, b[31:0]});

  // arithmetic requests of each step; operands of a request hold until done
  always @* begin
    alu_start = 1'b0;
    alu_op    = OP_ADD;
    alu_a     = tmp_reg;
    alu_b     = {W{1'b0}};
    alu_shift = 7'd0;
    div_start = 1'b0;
    case (step)
      ST_ALU: begin
        alu_start = !issued_reg;
        alu_op    = op;
        alu_a     = a;
        alu_b     = b;
        alu_shift = shift;
      end
      ST_MUL80: begin
        alu_start = !issued_reg;
        alu_op    = OP_MUL;
        alu_a     = {{(W - `MW_NCO_W) {1'b0}}, frac};
        alu_b     = {{(W - 7) {1'b0}}, 7'd80};
      end
      ST_PR: begin
        alu_start = !issued_reg;
        alu_op    = OP_SUB;
        alu_a     = {32'd0, count_reg, 32'd0};
        alu_b     = tmp_reg;
      end
      ST_DT: begin
        alu_start = !issued_reg;
        alu_op    = OP_SUB;
        alu_a     = {{(W - `MW_TICK_W) {1'b0}}, tp};
        alu_b     = {{(W - `MW_TICK_W) {1'b0}}, tref};
      end
      ST_M2: begin
        alu_start = !issued_reg;
        alu_op    = OP_MUL;
        alu_a     = {{(W - 32) {c2[31]}}, c2};
        alu_b     = {{(W - 32) {dt_reg[31]}}, dt_reg};
      end
      ST_RND32: begin
        alu_start = !issued_reg;
        alu_op    = OP_RND;
        alu_shift = 7'd32;
      end
      ST_C1E: begin
        alu_start = !issued_reg;
        alu_a     = {{(W - 32) {c1[31]}}, c1};
        alu_b     = tmp_reg;
      end
      ST_M1: begin
        alu_start = !issued_reg;
        alu_op    = OP_MUL;
        alu_b     = {{(W - 32) {dt_reg[31]}}, dt_reg};
      end
      ST_RND16: begin
        alu_start = !issued_reg;
        alu_op    = OP_RND;
        alu_shift = 7'd16;
      end
      ST_RHO: begin
        alu_start = !issued_reg;
        alu_a     = sext(c0);
        alu_b     = tmp_reg;
      end
      ST_RES: begin
        alu_start = !issued_reg;
        alu_op    = OP_SUB;
        alu_a     = sext(pr_reg);
        alu_b     = tmp_reg;
      end
      ST_WM_LO: begin
        alu_start = !issued_reg;
        alu_op    = OP_MUL;
        alu_a     = {{(W - `MW_WEIGHT_W) {1'b0}}, a[`MW_WEIGHT_W-1:0]};
        alu_b     = {{(W - 32) {1'b0}}, b[31:0]};
      end
      ST_WM_HI: begin
        alu_start = !issued_reg;
        alu_op    = OP_MUL;
        alu_a     = {{(W - `MW_WEIGHT_W) {1'b0}}, a[`MW_WEIGHT_W-1:0]};
        alu_b     = {{(W - 32) {b[63]}}, b[63:32]};
      end
      ST_WM_PROD: begin
        alu_start = !issued_reg;
        alu_a     = {hi_part_reg, 32'd0};
        alu_b     = tmp_reg;
      end
      ST_MN_ABS, ST_MN_NEG: begin
        alu_start = !issued_reg && ((step == ST_MN_NEG) || mean_value[W-1]);
        alu_op    = OP_SUB;
        alu_a     = {W{1'b0}};
        alu_b     = mean_value;
      end
      ST_MN_DIV: begin
        div_start = !issued_reg;
      end
      ST_MN_RND: begin
        alu_start = !issued_reg;
        alu_a     = {{(W - DIV_NUM_W) {1'b0}}, div_quot};
        alu_b     = {{(W - 1) {1'b0}}, round_up};
      end
      default: begin
      end
    endcase
  end

  // the last step answers in the clock its own result arrives
  wire last = (step_reg == ST_ALU) || (step_reg == ST_RES) || (step_reg == ST_WM_PROD) ||
      (step_reg == ST_MN_NEG) || ((step_reg == ST_MN_RND) && !neg_reg);
  wire finish = last && alu_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      step_reg    <= ST_IDLE;
      issued_reg  <= 1'b0;
      neg_reg     <= 1'b0;
      tmp_reg     <= {W{1'b0}};
      count_reg   <= 32'd0;
      dt_reg      <= 32'd0;
      pr_reg      <= {`MW_BIAS_W{1'b0}};
      hi_part_reg <= {`MW_BIAS_W{1'b0}};
    end else begin
      if (alu_done || div_done) begin
        issued_reg <= 1'b0;
      end else if (alu_start || div_start) begin
        issued_reg <= 1'b1;
      end

      if (finish) begin
        step_reg <= ST_IDLE;
      end else begin
        case (step)
          // pseudorange
          ST_N1: begin
            count_reg <= ts - tx;
            tmp_reg   <= {{(W - 16) {1'b0}}, chip, 6'd0} + {{(W - 14) {1'b0}}, chip, 4'd0};
            step_reg  <= ST_N2;
          end

          ST_N2: begin
            count_reg <= count_reg - tmp_reg[31:0];
            step_reg  <= ST_MUL80;
          end

          ST_PR: begin
            if (alu_done) begin
              pr_reg   <= alu_result[63:0];
              step_reg <= ST_DT;
            end
          end

          // prediction
          ST_CLAMP: begin
            if (tmp_reg[47:31] == {17{tmp_reg[47]}}) begin
              dt_reg <= tmp_reg[31:0];
            end else begin
              dt_reg <= tmp_reg[47] ? 32'h8000_0000 : 32'h7fff_ffff;
            end
            step_reg <= ST_M2;
          end

          ST_MUL80, ST_DT, ST_M2, ST_RND32, ST_C1E, ST_M1, ST_RND16, ST_RHO, ST_WM_LO, ST_MN_RND:
          begin
            if (step_reg == ST_IDLE) begin
              step_reg <= step;
            end else if (alu_done) begin
              tmp_reg  <= alu_result;
              step_reg <= step_reg + 5'd1;
            end
          end

          // weighted product
          ST_WM_HI: begin
            if (alu_done) begin
              hi_part_reg <= alu_result[63:0];
              step_reg    <= ST_WM_PROD;
            end
          end

          // mean: magnitude, quotient, rounding and sign
          ST_MN_ABS: begin
            if (step_reg == ST_IDLE) begin
              neg_reg  <= a[W-1];
              tmp_reg  <= a;
              step_reg <= a[W-1] ? ST_MN_ABS : ST_MN_DIV;
            end else if (alu_done) begin
              tmp_reg  <= alu_result;
              step_reg <= ST_MN_DIV;
            end
          end

          ST_MN_DIV: begin
            if (div_done) begin
              step_reg <= ST_MN_RND;
            end
          end

          ST_IDLE: begin
          end

          default: begin
            step_reg <= step;
          end
        endcase
      end
    end
  end

  assign done   = finish;
  assign result = alu_result;

endmodule
