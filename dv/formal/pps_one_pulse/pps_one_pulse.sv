`include "mw_defs.vh"

module pps_one_pulse (
    input logic clk,
    input logic rst_n,

    input logic                   s_target_valid,
    input logic [ `MW_TICK_W-1:0] s_target_tick,
    input logic [`MW_TFRAC_W-1:0] s_target_frac,
    input logic [ `MW_STEP_W-1:0] jump
);

  localparam logic [`MW_PERIOD_MS_W-1:0] PeriodMs = 10'd10;
  localparam logic [25:0] HalfPeriod = 26'd409200;

  logic                     started_reg = 1'b0;
  logic [   `MW_TICK_W-1:0] tick_reg;
  logic [  `MW_WIDTH_W-1:0] width_reg;

  logic                     pps;
  logic                     edge_stb;
  logic                     corr_evt;
  logic [`MW_CORR_PS_W-1:0] corr_ps;
  logic [   `MW_TICK_W-1:0] edge_tick;
  logic                     late_evt;
  logic [             31:0] pps_count;

  mw_pps u_pps (
      .clk           (clk),
      .rst_n         (rst_n),
      .tick          (tick_reg),
      .s_target_valid(s_target_valid),
      .s_target_tick (s_target_tick),
      .s_target_frac (s_target_frac),
      .act_width     (width_reg),
      .act_period_ms (PeriodMs),
      .pps           (pps),
      .edge_stb      (edge_stb),
      .corr_evt      (corr_evt),
      .corr_ps       (corr_ps),
      .edge_tick     (edge_tick),
      .late_evt      (late_evt),
      .pps_count     (pps_count)
  );

  // tick runs freely and may jump right after an edge, as a time step does
  always_ff @(posedge clk) begin
    started_reg <= 1'b1;
    width_reg   <= width_reg;
    tick_reg    <= tick_reg + 48'd1 + (edge_stb ? {{16{jump[31]}}, jump} : 48'd0);
  end

  always_comb begin
    if (!started_reg) assume (!rst_n);
  end

  // expected pin width for the constant width input
  logic [`MW_WIDTH_W-1:0] width_min1;
  logic [`MW_WIDTH_W-1:0] width_expected;
  assign width_min1 = (width_reg == '0) ? 24'd1 : width_reg;
  assign width_expected = ({2'b00, width_min1} > HalfPeriod) ? HalfPeriod[23:0] : width_min1;

  // clocks since reset, saturating
  logic [1:0] since_reset_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_reset_reg <= 2'd0;
    end else if (since_reset_reg != 2'd3) begin
      since_reset_reg <= since_reset_reg + 2'd1;
    end
  end

  // observers
  logic                   open_reg;
  logic                   pps_prev_reg;
  logic [`MW_WIDTH_W-1:0] high_count_reg;
  logic [            2:0] edge_late_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_reg       <= 1'b0;
      pps_prev_reg   <= 1'b0;
      high_count_reg <= '0;
      edge_late_reg  <= 3'd0;
    end else begin
      pps_prev_reg  <= pps;
      edge_late_reg <= {edge_late_reg[1:0], edge_stb};
      if (corr_evt) begin
        open_reg <= 1'b1;
      end else if (edge_stb) begin
        open_reg <= 1'b0;
      end
      if (edge_stb) begin
        high_count_reg <= 24'd1;
      end else if (pps) begin
        high_count_reg <= high_count_reg + 24'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (started_reg && rst_n) begin
      // one edge per posting, at the posted tick
      if (edge_stb) assert (open_reg);
      if (edge_stb) assert (tick_reg == edge_tick);
      if (corr_evt) assert (!open_reg);
      assert (!(open_reg && !edge_stb && tick_reg == edge_tick));

      // pin rises only at an edge and stays high for its width
      if (pps && !pps_prev_reg) assert (edge_stb);
      if (edge_stb) assert (pps);
      if (pps && !edge_stb) assert (high_count_reg < width_expected);
      if (pps_prev_reg && !pps) assert (high_count_reg == width_expected);
    end
  end

  // inductive strengthening: internal state agrees with the observers
  logic [47:0] target_tick;
  logic        round_up;

  assign target_tick = u_pps.target_tick_reg;
  assign round_up = u_pps.target_frac_reg[47];

  always_ff @(posedge clk) begin
    if (started_reg && rst_n) begin
      assert (!(u_pps.busy_reg && u_pps.armed_reg));
      if (u_pps.busy_reg) assert (u_pps.count_reg >= 7'd1 && u_pps.count_reg <= 7'd63);
      if (u_pps.busy_reg && u_pps.count_reg >= 7'd3) assert (since_reset_reg == 2'd3);
      if (u_pps.busy_reg && u_pps.count_reg < 7'd3)
        assert ({5'd0, since_reset_reg} >= u_pps.count_reg);
      if (u_pps.armed_reg || pps || edge_stb || corr_evt) assert (since_reset_reg == 2'd3);
      if (since_reset_reg == 2'd3) assert (u_pps.width_min_reg == width_min1);
      if (since_reset_reg != 2'd0) assert (u_pps.half_period_reg == HalfPeriod);
      if (since_reset_reg == 2'd3) assert (u_pps.half_left_reg == HalfPeriod - 26'd4);
      assert (u_pps.since_edge_reg == edge_late_reg);
      if (pps && edge_late_reg[0]) assert (high_count_reg == 24'd1);
      if (pps && edge_late_reg[1]) assert (high_count_reg == 24'd2);
      if (pps && edge_late_reg[2]) assert (high_count_reg == 24'd3);
      if (pps && !edge_stb && high_count_reg == 24'd1) assert (edge_late_reg[0]);
      if (pps && !edge_stb && high_count_reg == 24'd2) assert (edge_late_reg[1]);
      if (pps && !edge_stb && high_count_reg == 24'd3) assert (edge_late_reg[2]);
      if (pps && !edge_stb) assert (high_count_reg != 24'd0);
      if (edge_late_reg != 3'd0) assert (!u_pps.armed_reg && !edge_stb);
      if (edge_late_reg[0] && u_pps.busy_reg) assert (u_pps.count_reg <= 7'd1);
      if (edge_late_reg[1] && u_pps.busy_reg) assert (u_pps.count_reg <= 7'd2);
      if (edge_late_reg[2] && u_pps.busy_reg) assert (u_pps.count_reg <= 7'd3);
      if (edge_late_reg != 3'd0) assert (since_reset_reg == 2'd3);
      if (corr_evt) assert (u_pps.armed_reg && !u_pps.busy_reg);
      if (edge_stb) assert (!u_pps.armed_reg && !u_pps.busy_reg);
      assert (open_reg == ((u_pps.armed_reg && !corr_evt) || edge_stb));
      if (u_pps.armed_reg) assert (u_pps.fire_tick_reg + 48'd1 == edge_tick);
      if (u_pps.busy_reg && u_pps.count_reg >= 7'd2) begin
        assert (u_pps.edge_reg == target_tick + {47'd0, round_up});
        assert (u_pps.before_reg + 48'd1 == u_pps.edge_reg);
      end
      // the period limit takes hold three clocks after the edge
      if (pps && !edge_stb && high_count_reg <= 24'd3)
        assert (high_count_reg + u_pps.width_count_reg + 24'd1 == width_min1);
      if (pps && !edge_stb && high_count_reg > 24'd3)
        assert (high_count_reg + u_pps.width_count_reg + 24'd1 == width_expected);
      if (edge_stb) assert (u_pps.width_count_reg + 24'd1 == width_min1);
      if (!pps) assert (!edge_stb);
    end
  end

endmodule
