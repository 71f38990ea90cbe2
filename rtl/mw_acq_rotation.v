module mw_acq_rotation (
    input  wire [3:0] index,
    output reg  [3:0] cos_value,
    output reg  [3:0] sin_value
);

  // round(6 cos) and round(6 sin) of (index + 1/2) pi / 8
  always @(*) begin
    case (index)
      4'd0: begin
        cos_value = 4'sd6;
        sin_value = 4'sd1;
      end
      4'd1: begin
        cos_value = 4'sd5;
        sin_value = 4'sd3;
      end
      4'd2: begin
        cos_value = 4'sd3;
        sin_value = 4'sd5;
      end
      4'd3: begin
        cos_value = 4'sd1;
        sin_value = 4'sd6;
      end
      4'd4: begin
        cos_value = -4'sd1;
        sin_value = 4'sd6;
      end
      4'd5: begin
        cos_value = -4'sd3;
        sin_value = 4'sd5;
      end
      4'd6: begin
        cos_value = -4'sd5;
        sin_value = 4'sd3;
      end
      4'd7: begin
        cos_value = -4'sd6;
        sin_value = 4'sd1;
      end
      4'd8: begin
        cos_value = -4'sd6;
        sin_value = -4'sd1;
      end
      4'd9: begin
        cos_value = -4'sd5;
        sin_value = -4'sd3;
      end
      4'd10: begin
        cos_value = -4'sd3;
        sin_value = -4'sd5;
      end
      4'd11: begin
        cos_value = -4'sd1;
        sin_value = -4'sd6;
      end
      4'd12: begin
        cos_value = 4'sd1;
        sin_value = -4'sd6;
      end
      4'd13: begin
        cos_value = 4'sd3;
        sin_value = -4'sd5;
      end
      4'd14: begin
        cos_value = 4'sd5;
        sin_value = -4'sd3;
      end
      default: begin
        cos_value = 4'sd6;
        sin_value = -4'sd1;
      end
    endcase
  end

endmodule
