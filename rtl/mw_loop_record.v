module mw_loop_record #(
    parameter WORDS = 8
) (
    input wire clk,
    input wire rst_n,

    input wire                start,
    input wire [         3:0] length,
    input wire [WORDS*32-1:0] words,

    output wire        m_rec_valid,
    output wire        m_rec_first,
    output wire [31:0] m_rec_data,
    output wire        busy
);

  reg            valid_reg;
  reg            first_reg;
  reg     [31:0] data_reg;
  reg     [ 3:0] index_reg;
  reg     [ 3:0] length_reg;

  reg     [31:0] word_at_index;
  integer        position;
  always @(*) begin
    word_at_index = words[31:0];
    for (position = 0; position < WORDS; position = position + 1) begin
      if (index_reg == position[3:0]) word_at_index = words[position*32+:32];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg  <= 1'b0;
      first_reg  <= 1'b0;
      data_reg   <= 32'd0;
      index_reg  <= 4'd0;
      length_reg <= 4'd0;
    end else if (start) begin
      valid_reg  <= 1'b1;
      first_reg  <= 1'b1;
      data_reg   <= words[31:0];
      index_reg  <= 4'd1;
      length_reg <= length;
    end else begin
      first_reg <= 1'b0;
      if (valid_reg && (index_reg < length_reg)) begin
        data_reg  <= word_at_index;
        index_reg <= index_reg + 4'd1;
      end else begin
        valid_reg <= 1'b0;
      end
    end
  end

  assign m_rec_valid = valid_reg;
  assign m_rec_first = first_reg;
  assign m_rec_data  = data_reg;
  assign busy        = valid_reg;

endmodule
