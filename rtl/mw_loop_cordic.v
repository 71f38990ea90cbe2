module mw_loop_cordic (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               start,
    input  wire signed [21:0] x_in,
    input  wire signed [21:0] y_in,
    output wire               busy,
    output wire signed [20:0] angle,
    output wire        [23:0] magnitude
);

  reg               busy_reg;
  reg        [ 3:0] iter_reg;
  reg               zero_reg;
  reg signed [23:0] x_reg;
  reg signed [23:0] y_reg;
  reg signed [20:0] z_reg;

  reg signed [20:0] step_angle;

  // round(atan(2^-i) / (2 pi) * 2^20)
  always @(*) begin
    case (iter_reg)
      4'd0: step_angle = 21'sd131072;
      4'd1: step_angle = 21'sd77376;
      4'd2: step_angle = 21'sd40884;
      4'd3: step_angle = 21'sd20753;
      4'd4: step_angle = 21'sd10417;
      4'd5: step_angle = 21'sd5213;
      4'd6: step_angle = 21'sd2607;
      4'd7: step_angle = 21'sd1304;
      4'd8: step_angle = 21'sd652;
      4'd9: step_angle = 21'sd326;
      4'd10: step_angle = 21'sd163;
      4'd11: step_angle = 21'sd81;
      4'd12: step_angle = 21'sd41;
      4'd13: step_angle = 21'sd20;
      4'd14: step_angle = 21'sd10;
      default: step_angle = 21'sd5;
    endcase
  end

  wire signed [23:0] x_shift = x_reg >>> iter_reg;
  wire signed [23:0] y_shift = y_reg >>> iter_reg;
  wire               rotate_down = ~y_reg[23];

  wire signed [23:0] x_start = x_in[21] ? -{{2{x_in[21]}}, x_in} : {{2{x_in[21]}}, x_in};
  wire signed [23:0] y_start = x_in[21] ? -{{2{y_in[21]}}, y_in} : {{2{y_in[21]}}, y_in};

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= 1'b0;
      iter_reg <= 4'd0;
      zero_reg <= 1'b0;
      x_reg    <= 24'sd0;
      y_reg    <= 24'sd0;
      z_reg    <= 21'sd0;
    end else begin
      if (start) begin
        busy_reg <= 1'b1;
        iter_reg <= 4'd0;
        zero_reg <= (x_in == 22'sd0) && (y_in == 22'sd0);
        x_reg    <= x_start;
        y_reg    <= y_start;
        z_reg    <= 21'sd0;
      end else if (busy_reg) begin
        if (rotate_down) begin
          x_reg <= x_reg + y_shift;
          y_reg <= y_reg - x_shift;
          z_reg <= z_reg + step_angle;
        end else begin
          x_reg <= x_reg - y_shift;
          y_reg <= y_reg + x_shift;
          z_reg <= z_reg - step_angle;
        end
        iter_reg <= iter_reg + 4'd1;
        if (iter_reg == 4'd15) begin
          busy_reg <= 1'b0;
        end
      end
    end
  end

  assign busy      = busy_reg;
  assign angle     = zero_reg ? 21'sd0 : z_reg;
  assign magnitude = x_reg;

endmodule
