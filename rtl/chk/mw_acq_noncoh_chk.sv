`include "mw_defs.vh"

module mw_acq_noncoh_chk (
    input logic clk,
    input logic rst_n,

    input logic                       abort,
    input logic                       noise_clear,
    input logic                       dump_valid,
    input logic                       m_max_valid,
    input logic [  `MW_ACQ_TAP_W-1:0] m_max_tap,
    input logic [  `MW_ACQ_PHASE_W:0] m_max_phase,
    input logic                       m_max_end,
    input logic [`MW_ACQ_NOISE_W-1:0] noise_sum,
    input logic                       busy,

    input logic                       run_reg,
    input logic                       v4_reg,
    input logic                       v5_reg,
    input logic                       ms_last_reg,
    input logic                       first_reg,
    input logic [`MW_ACQ_PHASE_W-1:0] k0_reg,
    input logic [ `MW_ACQ_CELL_W-1:0] cell4_reg,
    input logic [ `MW_ACQ_CELL_W-1:0] max_old,
    input logic [ `MW_ACQ_CELL_W-1:0] max_value5_reg
);

  localparam int Taps = `MW_ACQ_TAPS;

  logic [7:0] entries_reg;
  logic [7:0] stream_reg;
  logic       owed_reg;

  // cells finished since the last dump, and the maxima stream in progress
  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      entries_reg <= '0;
      stream_reg  <= '0;
      owed_reg    <= 1'b0;
    end else begin
      if (dump_valid) begin
        entries_reg <= '0;
        owed_reg    <= 1'b1;
      end else if (v5_reg) begin
        entries_reg <= entries_reg + 8'd1;
        if (entries_reg == 8'(Taps - 1)) owed_reg <= 1'b0;
      end
      if (m_max_valid) stream_reg <= m_max_end ? 8'd0 : stream_reg + 8'd1;
    end
  end

  // reset and abort
  a_noncoh_reset :
  assert property (@(posedge clk) !rst_n |=> !busy && !m_max_valid && noise_sum == '0);
  a_abort_idle :
  assert property (@(posedge clk) disable iff (!rst_n) abort |=> !busy && !m_max_valid);
  a_noise_clear :
  assert property (@(posedge clk) disable iff (!rst_n) noise_clear |=> noise_sum == '0);

  // the squarer finishes every correlator of a dump before the next dump
  a_squarer_done :
  assert property (@(posedge clk) disable iff (!rst_n) dump_valid |-> !run_reg && !owed_reg);
  a_no_cell_lost :
  assert property (@(posedge clk) disable iff (!rst_n) v5_reg |-> entries_reg < 8'(Taps));
  a_busy_while_owed :
  assert property (@(posedge clk) disable iff (!rst_n) owed_reg |-> busy);

  // 128 maxima in tap order, phase k0 + tap
  a_max_order :
  assert property (@(posedge clk) disable iff (!rst_n) m_max_valid |-> 8'(m_max_tap) == stream_reg);
  a_max_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_max_valid |-> m_max_end == (m_max_tap == `MW_ACQ_TAP_W'(Taps - 1)));
  a_max_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_max_valid |-> m_max_phase == {1'b0, k0_reg} + {{(`MW_ACQ_PHASE_W + 1 - `MW_ACQ_TAP_W) {1'b0}}, m_max_tap});
  a_max_from_last_ms :
  assert property (@(posedge clk) disable iff (!rst_n) m_max_valid |-> ms_last_reg && v5_reg);

  // a later bin replaces a maximum only with a larger cell
  a_max_keeps_larger :
  assert property (@(posedge clk) disable iff (!rst_n)
      v4_reg && ms_last_reg && !first_reg |=> max_value5_reg >= $past(
      max_old
  ) && max_value5_reg >= $past(
      cell4_reg
  ));
  a_first_bin_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
      v4_reg && ms_last_reg && first_reg |=> max_value5_reg == $past(
      cell4_reg
  ));

  // the noise sum only grows within a search
  a_noise_grows :
  assert property (@(posedge clk) disable iff (!rst_n || noise_clear) $past(
      rst_n && !noise_clear
  ) |-> noise_sum >= $past(
      noise_sum
  ));

endmodule

bind mw_acq_noncoh mw_acq_noncoh_chk u_mw_acq_noncoh_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .abort         (abort),
    .noise_clear   (noise_clear),
    .dump_valid    (dump_valid),
    .m_max_valid   (m_max_valid),
    .m_max_tap     (m_max_tap),
    .m_max_phase   (m_max_phase),
    .m_max_end     (m_max_end),
    .noise_sum     (noise_sum),
    .busy          (busy),
    .run_reg       (run_reg),
    .v4_reg        (v4_reg),
    .v5_reg        (v5_reg),
    .ms_last_reg   (ms_last_reg),
    .first_reg     (first_reg),
    .k0_reg        (k0_reg),
    .cell4_reg     (cell4_reg),
    .max_old       (max_old),
    .max_value5_reg(max_value5_reg)
);
