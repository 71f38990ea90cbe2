`include "mw_defs.vh"

module mw_pps_chk (
    input logic clk,
    input logic rst_n,

    input logic [`MW_TICK_W-1:0] tick,

    input logic                   s_target_valid,
    input logic [ `MW_TICK_W-1:0] s_target_tick,
    input logic [`MW_TFRAC_W-1:0] s_target_frac,

    input logic                     pps,
    input logic                     edge_stb,
    input logic                     corr_evt,
    input logic [`MW_CORR_PS_W-1:0] corr_ps,
    input logic [   `MW_TICK_W-1:0] edge_tick,
    input logic                     late_evt,

    input logic [    `MW_WIDTH_W-1:0] act_width,
    input logic [`MW_PERIOD_MS_W-1:0] act_period_ms,

    input logic                   busy_reg,
    input logic                   armed_reg,
    input logic [ `MW_TICK_W-1:0] target_tick_reg,
    input logic [`MW_TFRAC_W-1:0] target_frac_reg
);

  localparam int TicksPerMs = 81840;
  localparam int CorrPsMax = 6110;
  localparam int TicksPerHalfMs = 40920;

  logic                   open_reg;
  logic [`MW_WIDTH_W-1:0] high_count_reg;
  logic [`MW_WIDTH_W-1:0] width_edge_reg;
  logic [           25:0] half_after_reg;
  logic                   edge_d1_reg;
  logic [`MW_WIDTH_W-1:0] pulse_width;
  logic [           95:0] target_full;
  logic [           95:0] edge_plus_corr;
  logic [           47:0] ahead;

  assign target_full = {target_tick_reg, target_frac_reg};
  assign edge_plus_corr = {edge_tick, 48'd0} + {{48{target_frac_reg[47]}}, target_frac_reg};
  assign ahead = edge_tick - tick;

  // width before the copy at the edge, limited by half the period copied there
  assign pulse_width = (edge_d1_reg || {2'b00, width_edge_reg} <= half_after_reg) ?
      width_edge_reg : half_after_reg[`MW_WIDTH_W-1:0];

  // posted edge not yet fired, and pin high time since the edge
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_reg       <= 1'b0;
      high_count_reg <= '0;
      width_edge_reg <= '0;
      half_after_reg <= '0;
      edge_d1_reg    <= 1'b0;
    end else begin
      edge_d1_reg <= edge_stb;
      if (edge_d1_reg) begin
        half_after_reg <= 26'(act_period_ms) * 26'(TicksPerHalfMs);
      end
      if (corr_evt) begin
        open_reg <= 1'b1;
      end else if (edge_stb) begin
        open_reg <= 1'b0;
      end
      if (edge_stb) begin
        high_count_reg <= 24'd1;
        width_edge_reg <= (act_width == '0) ? 24'd1 : act_width;
      end else if (pps) begin
        high_count_reg <= high_count_reg + 24'd1;
      end
    end
  end

  // reset
  a_pps_reset :
  assert property (@(posedge clk) !rst_n |=> !pps && !edge_stb && !corr_evt);

  // target intake only while idle
  a_target_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) s_target_valid |-> !busy_reg && !armed_reg);

  // one edge per posting, at the posted tick
  a_edge_after_post :
  assert property (@(posedge clk) disable iff (!rst_n) edge_stb |-> open_reg);
  a_edge_at_tick :
  assert property (@(posedge clk) disable iff (!rst_n) edge_stb |-> tick == edge_tick);
  a_no_post_while_open :
  assert property (@(posedge clk) disable iff (!rst_n) corr_evt |-> !open_reg);
  a_posted_edge_fires :
  assert property (@(posedge clk) disable iff (!rst_n) !(open_reg && !edge_stb && tick == edge_tick));

  // posting at least 1 ms ahead unless flagged late
  a_post_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      corr_evt && !late_evt |-> !ahead[47] && ahead >= 48'(TicksPerMs));
  a_late_with_post :
  assert property (@(posedge clk) disable iff (!rst_n) late_evt |-> corr_evt);

  // edge plus correction is the target
  a_edge_plus_corr :
  assert property (@(posedge clk) disable iff (!rst_n) corr_evt |-> edge_plus_corr == target_full);
  a_corr_ps_range :
  assert property (@(posedge clk) disable iff (!rst_n) corr_evt |-> $signed(
      corr_ps
  ) <= CorrPsMax && $signed(
      corr_ps
  ) >= -CorrPsMax);

  // pin rises only at an edge and stays high for its width
  a_pps_rise :
  assert property (@(posedge clk) disable iff (!rst_n) pps && !$past(pps) |-> edge_stb);
  a_edge_pin_high :
  assert property (@(posedge clk) disable iff (!rst_n) edge_stb |-> pps);
  a_pps_width_max :
  assert property (@(posedge clk) disable iff (!rst_n) pps && !edge_stb |-> high_count_reg < pulse_width);
  a_pps_width_full :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      pps
  ) && !pps && $past(
      rst_n
  ) |-> high_count_reg == pulse_width);

  // cover points
  localparam int CorrPsNear = 6100;

  c_post_late :
  cover property (@(posedge clk) disable iff (!rst_n) late_evt);
  c_corr_high :
  cover property (@(posedge clk) disable iff (!rst_n) corr_evt && $signed(corr_ps) >= CorrPsNear);
  c_corr_low :
  cover property (@(posedge clk) disable iff (!rst_n) corr_evt && $signed(corr_ps) <= -CorrPsNear);
  c_width_cut :
  cover property (@(posedge clk) disable iff (!rst_n) $past(
      pps
  ) && !pps && pulse_width < width_edge_reg);

endmodule

bind mw_pps mw_pps_chk u_mw_pps_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .tick           (tick),
    .s_target_valid (s_target_valid),
    .s_target_tick  (s_target_tick),
    .s_target_frac  (s_target_frac),
    .pps            (pps),
    .edge_stb       (edge_stb),
    .corr_evt       (corr_evt),
    .corr_ps        (corr_ps),
    .edge_tick      (edge_tick),
    .late_evt       (late_evt),
    .act_width      (act_width),
    .act_period_ms  (act_period_ms),
    .busy_reg       (busy_reg),
    .armed_reg      (armed_reg),
    .target_tick_reg(target_tick_reg),
    .target_frac_reg(target_frac_reg)
);
