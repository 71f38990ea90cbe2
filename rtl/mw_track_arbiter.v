module mw_track_arbiter #(
    parameter N = 14,
    parameter PTR_W = 4
) (
    input wire clk,
    input wire rst_n,

    input  wire [N-1:0] req,
    output wire [N-1:0] gnt
);

  reg [PTR_W-1:0] ptr_reg;

  // requesters at or above the pointer first, then the rest from zero
  reg [N-1:0] high_mask;
  integer i;
  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      high_mask[i] = i >= ptr_reg;
    end
  end

  wire [N-1:0] req_high = req & high_mask;
  wire [N-1:0] req_pick = (|req_high) ? req_high : req;
  wire [N-1:0] gnt_onehot = req_pick & ~(req_pick -{{(N - 1) {1'b0}}, 1'b1});

  reg [PTR_W-1:0] gnt_next_ptr;
  integer j;
  always @(*) begin
    gnt_next_ptr = ptr_reg;
    for (j = 0; j < N; j = j + 1) begin
      if (gnt_onehot[j]) begin
        gnt_next_ptr = (j == N - 1) ? {PTR_W{1'b0}} : j[PTR_W-1:0] + {{(PTR_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ptr_reg <= {PTR_W{1'b0}};
    end else begin
      ptr_reg <= gnt_next_ptr;
    end
  end

  assign gnt = gnt_onehot;

endmodule
