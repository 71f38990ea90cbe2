module mw_div_iter_chk #(
    parameter int NUM_W = 64,
    parameter int DEN_W = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             start,
    input logic [NUM_W-1:0] numer,
    input logic [DEN_W-1:0] denom,
    input logic             busy,
    input logic             done,
    input logic [NUM_W-1:0] quot,
    input logic [DEN_W-1:0] rem
);

  logic [      NUM_W-1:0] numer_reg;
  logic [      DEN_W-1:0] denom_reg;
  logic [           15:0] age_reg;
  logic                   open_reg;
  logic [NUM_W+DEN_W-1:0] product;

  assign product = quot * denom_reg + rem;

  // operands and age of the division in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_reg <= 1'b0;
      age_reg  <= '0;
    end else if (start) begin
      open_reg  <= 1'b1;
      age_reg   <= '0;
      numer_reg <= numer;
      denom_reg <= denom;
    end else if (done) begin
      open_reg <= 1'b0;
    end else if (open_reg) begin
      age_reg <= age_reg + 16'd1;
    end
  end

  // strobe and latency
  a_div_done_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done);
  a_div_done_opened :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> open_reg && !busy);
  a_div_latency :
  assert property (@(posedge clk) disable iff (!rst_n) open_reg |-> age_reg <= NUM_W + 1);

  // quotient and remainder
  a_div_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && denom_reg != '0 |-> product == {{DEN_W{1'b0}}, numer_reg} && rem < denom_reg);
  a_div_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && denom_reg == '0 |-> quot == '1 && rem == numer_reg[DEN_W-1:0]);

endmodule

bind mw_div_iter mw_div_iter_chk #(
    .NUM_W(NUM_W),
    .DEN_W(DEN_W)
) u_mw_div_iter_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .start(start),
    .numer(numer),
    .denom(denom),
    .busy (busy),
    .done (done),
    .quot (quot),
    .rem  (rem)
);
