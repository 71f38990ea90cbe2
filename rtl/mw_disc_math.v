module mw_disc_math (
    input wire clk,
    input wire rst_n,

    input  wire        start,
    input  wire [ 2:0] kind,
    input  wire [ 1:0] op,
    input  wire [95:0] a,
    input  wire [95:0] b,
    input  wire [ 6:0] shift,
    input  wire [ 9:0] period,
    output wire        done,
    output wire [95:0] result
);

  localparam W = 96;
  localparam MANT_W = 27;

  localparam [W-1:0] RATE_IN_MAX = {{(W - 47) {1'b0}}, {47{1'b1}}};

  localparam OP_ADD = 2'd0;
  localparam OP_SUB = 2'd1;
  localparam OP_MUL = 2'd2;
  localparam OP_RND = 2'd3;

  // request kinds
  localparam KIND_ALU = 3'd0;
  localparam KIND_GAIN = 3'd1;
  localparam KIND_DRIFT = 3'd2;
  localparam KIND_RATE = 3'd3;
  localparam KIND_FILT = 3'd4;
  localparam KIND_DIV = 3'd5;

  // steps
  localparam ST_IDLE = 5'd0;
  localparam ST_ALU = 5'd1;
  localparam ST_DIV = 5'd2;
  localparam ST_GM_LO = 5'd3;
  localparam ST_GM_HI = 5'd4;
  localparam ST_GM_ADD = 5'd5;
  localparam ST_GM_RND = 5'd6;
  localparam ST_DP_LO = 5'd7;
  localparam ST_DP_HI = 5'd8;
  localparam ST_DP_ADD = 5'd9;
  localparam ST_RA_ABS = 5'd10;
  localparam ST_RA_DIV = 5'd11;
  localparam ST_RA_INC = 5'd12;
  localparam ST_RA_NEG = 5'd13;
  localparam ST_FI_SUB = 5'd14;
  localparam ST_FI_RND = 5'd15;
  localparam ST_FI_ADD = 5'd16;

  reg  [  4:0] step_reg;
  reg          issued_reg;
  reg          neg_reg;
  reg  [W-1:0] tmp_reg;
  reg  [ 63:0] hi_part_reg;

  // shared arithmetic
  reg          alu_start;
  reg  [  1:0] alu_op;
  reg  [W-1:0] alu_a;
  reg  [W-1:0] alu_b;
  reg  [  6:0] alu_shift;
  wire         alu_done;
  wire [W-1:0] alu_result;

  reg          div_start;
  reg  [W-1:0] div_numer;
  reg  [ 31:0] div_denom;
  // the divider is only started from an idle step, so its busy flag is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire         div_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  wire         div_done;
  wire [W-1:0] div_quot;
  wire [ 31:0] div_rem;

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
      .NUM_W(W),
      .DEN_W(32)
  ) u_div (
      .clk  (clk),
      .rst_n(rst_n),
      .start(div_start),
      .numer(div_numer),
      .denom(div_denom),
      .busy (div_busy),
      .done (div_done),
      .quot (div_quot),
      .rem  (div_rem)
  );

  function [W-1:0] sext;
    input [63:0] value;
    begin
      sext = {{(W - 64) {value[63]}}, value};
    end
  endfunction

  function [W-1:0] sat64;
    input [W-1:0] value;
    begin
      if (value[W-1:63] == {(W - 63) {value[W-1]}}) sat64 = value;
      else if (value[W-1]) sat64 = sext({1'b1, 63'd0});
      else sat64 = sext({1'b0, {63{1'b1}}});
    end
  endfunction

  // the first step of a request is issued in its start clock
  reg [4:0] first_step;
  always @* begin
    case (kind)
      KIND_GAIN:  first_step = ST_GM_LO;
      KIND_DRIFT: first_step = ST_DP_LO;
      KIND_RATE:  first_step = ST_RA_ABS;
      KIND_FILT:  first_step = ST_FI_SUB;
      KIND_DIV:   first_step = ST_DIV;
      KIND_ALU:   first_step = ST_ALU;
      default:    first_step = ST_ALU;
    endcase
  end
  wire [4:0] step = (step_reg == ST_IDLE) ? (start ? first_step : ST_IDLE) : step_reg;

  // the value being rated is the request's own until the magnitude is taken
  wire [W-1:0] rate_value = (step_reg == ST_IDLE) ? a : tmp_reg;
  wire rate_in_over = (tmp_reg[W-1:47] != {(W - 47) {1'b0}});
  wire [32:0] rem_twice = {div_rem, 1'b0};
  wire rate_round_up = (rem_twice >= {23'd0, period});
  wire [32:0] gain_mant = {{(33 - MANT_W) {a[MANT_W-1]}}, a[MANT_W-1:0]};

  // arithmetic requests of each step; operands of a request hold until done
  always @* begin
    alu_start = 1'b0;
    alu_op    = OP_ADD;
    alu_a     = tmp_reg;
    alu_b     = {W{1'b0}};
    alu_shift = 7'd0;
    div_start = 1'b0;
    div_numer = a;
    div_denom = {22'd0, period};
    case (step)
      ST_ALU: begin
        alu_start = !issued_reg;
        alu_op    = op;
        alu_a     = a;
        alu_b     = b;
        alu_shift = shift;
      end
      ST_DIV: begin
        div_start = !issued_reg;
        div_denom = b[31:0];
      end
      ST_GM_LO: begin
        alu_start = !issued_reg;
        alu_op    = OP_MUL;
        alu_a     = {{(W - 33) {1'b0}}, gain_mant};
        alu_b     = {{(W - 32) {1'b0}}, b[31:0]};
      end
      ST_GM_HI: begin
        alu_start = !issued_reg;
        alu_op    = OP_MUL;
        alu_a     = {{(W - 33) {1'b0}}, gain_mant};
        alu_b     = {{(W - 33) {1'b0}}, b[63], b[63:32]};
      end
      ST_GM_ADD, ST_DP_ADD: begin
        alu_start = !issued_reg;
        alu_a     = {hi_part_reg, 32'd0};
        alu_b     = tmp_reg;
      end
      ST_GM_RND: begin
        alu_start = !issued_reg;
        alu_op    = OP_RND;
        alu_shift = {2'b00, a[31:27]} + 7'd8;
      end
      ST_DP_LO: begin
        alu_start = !issued_reg;
        alu_op    = OP_MUL;
        alu_a     = {{(W - 32) {1'b0}}, a[31:0]};
        alu_b     = {{(W - 10) {1'b0}}, period};
      end
      ST_DP_HI: begin
        alu_start = !issued_reg;
        alu_op    = OP_MUL;
        alu_a     = {{(W - 33) {1'b0}}, a[63], a[63:32]};
        alu_b     = {{(W - 10) {1'b0}}, period};
      end
      ST_RA_ABS, ST_RA_NEG: begin
        alu_start = !issued_reg && (rate_value[W-1] || (step == ST_RA_NEG));
        alu_op    = OP_SUB;
        alu_a     = {W{1'b0}};
        alu_b     = rate_value;
      end
      ST_RA_DIV: begin
        div_start = !issued_reg;
        div_numer = rate_in_over ? {RATE_IN_MAX[W-17:0], 16'd0} : {tmp_reg[W-17:0], 16'd0};
      end
      ST_RA_INC: begin
        alu_start = !issued_reg;
        alu_a     = div_quot;
        alu_b     = {{(W - 1) {1'b0}}, rate_round_up};
      end
      ST_FI_SUB: begin
        alu_start = !issued_reg;
        alu_op    = OP_SUB;
        alu_a     = a;
        alu_b     = sext(b[63:0]);
      end
      ST_FI_RND: begin
        alu_start = !issued_reg;
        alu_op    = OP_RND;
        alu_shift = shift;
      end
      ST_FI_ADD: begin
        alu_start = !issued_reg;
        alu_a     = sext(b[63:0]);
        alu_b     = tmp_reg;
      end
      default: begin
      end
    endcase
  end

  // the last step answers in the clock its own result arrives
  wire last_alu = (step_reg == ST_ALU) || (step_reg == ST_GM_RND) || (step_reg == ST_DP_ADD) ||
      (step_reg == ST_FI_ADD) || (step_reg == ST_RA_NEG) || ((step_reg == ST_RA_INC) && !neg_reg);
  wire finish = (last_alu && alu_done) || ((step_reg == ST_DIV) && div_done);

  always @(posedge clk) begin
    if (!rst_n) begin
      step_reg    <= ST_IDLE;
      issued_reg  <= 1'b0;
      neg_reg     <= 1'b0;
      tmp_reg     <= {W{1'b0}};
      hi_part_reg <= 64'd0;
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
          ST_GM_LO, ST_DP_LO, ST_FI_SUB, ST_FI_RND: begin
            if (step_reg == ST_IDLE) begin
              step_reg <= step;
            end else if (alu_done) begin
              tmp_reg  <= alu_result;
              step_reg <= step_reg + 5'd1;
            end
          end

          ST_GM_HI, ST_DP_HI: begin
            if (alu_done) begin
              hi_part_reg <= alu_result[63:0];
              step_reg    <= step_reg + 5'd1;
            end
          end

          ST_GM_ADD: begin
            if (alu_done) begin
              tmp_reg  <= alu_result;
              step_reg <= ST_GM_RND;
            end
          end

          // change per epoch to change per ms
          ST_RA_ABS: begin
            if (step_reg == ST_IDLE) begin
              neg_reg  <= a[W-1];
              tmp_reg  <= a;
              step_reg <= a[W-1] ? ST_RA_ABS : ST_RA_DIV;
            end else if (alu_done) begin
              tmp_reg  <= alu_result;
              step_reg <= ST_RA_DIV;
            end
          end

          ST_RA_DIV: begin
            if (div_done) begin
              step_reg <= ST_RA_INC;
            end
          end

          ST_RA_INC: begin
            if (alu_done) begin
              tmp_reg  <= alu_result;
              step_reg <= ST_RA_NEG;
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

  assign done = finish;
  assign result = (step_reg == ST_GM_RND) ? sat64(
      alu_result
  ) : (step_reg == ST_DIV) ? div_quot : alu_result;

endmodule
