`include "mw_defs.vh"

module mw_acq_front_chk (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     fe_valid,
    input logic                     fe_first,
    input logic                     dec_valid,
    input logic [`MW_ACQ_SMP_W-1:0] dec_i,
    input logic [`MW_ACQ_SMP_W-1:0] dec_q
);

  localparam int Latency = 3;
  localparam logic signed [`MW_ACQ_SMP_W-1:0] SmpMax = `MW_ACQ_SMP_MAX;

  logic [2:0] slot_reg;
  logic [2:0] slot;
  logic       eighth;

  // position of each sample in its group of eight
  assign slot   = fe_first ? 3'd0 : slot_reg;
  assign eighth = fe_valid && slot == 3'd7;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_reg <= 3'd0;
    end else if (fe_valid) begin
      slot_reg <= slot + 3'd1;
    end
  end

  // inputs
  a_front_first_valid :
  assert property (@(posedge clk) disable iff (!rst_n) fe_first |-> fe_valid);

  // one output per eight samples at a fixed latency
  a_front_dec_after_eighth :
  assert property (@(posedge clk) disable iff (!rst_n) eighth |-> ##Latency dec_valid);
  a_front_dec_from_eighth :
  assert property (@(posedge clk) disable iff (!rst_n) dec_valid |-> $past(eighth, Latency));

  // symmetric 4-bit range
  a_front_dec_range :
  assert property (@(posedge clk) disable iff (!rst_n) dec_valid |-> $signed(
      dec_i
  ) >= -SmpMax && $signed(
      dec_i
  ) <= SmpMax && $signed(
      dec_q
  ) >= -SmpMax && $signed(
      dec_q
  ) <= SmpMax);

endmodule

bind mw_acq_front mw_acq_front_chk u_mw_acq_front_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .fe_valid (fe_valid),
    .fe_first (fe_first),
    .dec_valid(dec_valid),
    .dec_i    (dec_i),
    .dec_q    (dec_q)
);
