`include "mw_defs.vh"

module mw_acq_peak_chk #(
    parameter int K = 2046
) (
    input logic clk,
    input logic rst_n,

    input logic                       clear,
    input logic                       s_valid,
    input logic [  `MW_ACQ_PHASE_W:0] s_phase,
    input logic                       done,
    input logic [ `MW_ACQ_CELL_W-1:0] peak_value,
    input logic [`MW_ACQ_PHASE_W-1:0] peak_phase,
    input logic [ `MW_ACQ_CELL_W-1:0] second_value,

    input logic                      lin_have_reg,
    input logic [`MW_ACQ_CELL_W-1:0] lin_peak_reg,
    input logic [`MW_ACQ_CELL_W-1:0] lin_second_reg,
    input logic [`MW_ACQ_CELL_W-1:0] behind_max_reg
);

  logic [`MW_ACQ_PHASE_W:0] next_reg;

  // phases arrive in order, one group after the other
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      next_reg <= '0;
    end else if (s_valid) begin
      next_reg <= s_phase + 1'b1;
    end
  end

  // reset
  a_peak_reset :
  assert property (@(posedge clk) !rst_n |=> !done);

  // the result
  a_peak_over_second :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> peak_value >= second_value);
  a_peak_phase_range :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> 32'(peak_phase) < K);
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done);
  a_done_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> $past(
      s_valid && 32'(s_phase) == K - 1, 2
  ));

  // running values never pass the peak they belong to
  a_lin_second :
  assert property (@(posedge clk) disable iff (!rst_n) lin_have_reg |-> lin_second_reg <= lin_peak_reg);
  a_lin_behind :
  assert property (@(posedge clk) disable iff (!rst_n) lin_have_reg |-> behind_max_reg <= lin_peak_reg);

  // input order, as the unit drives it
  a_phase_order :
  assert property (@(posedge clk) disable iff (!rst_n || clear) s_valid |-> s_phase == next_reg);

endmodule

bind mw_acq_peak mw_acq_peak_chk #(
    .K(K)
) u_mw_acq_peak_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .clear         (clear),
    .s_valid       (s_valid),
    .s_phase       (s_phase),
    .done          (done),
    .peak_value    (peak_value),
    .peak_phase    (peak_phase),
    .second_value  (second_value),
    .lin_have_reg  (lin_have_reg),
    .lin_peak_reg  (lin_peak_reg),
    .lin_second_reg(lin_second_reg),
    .behind_max_reg(behind_max_reg)
);
