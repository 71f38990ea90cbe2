`include "mw_defs.vh"

module mw_sol_keep (
    input wire clk,
    input wire rst_n,

    input wire                            edge_stb,
    input wire                            shd_single,
    input wire [            `MW_CH_W-1:0] shd_single_ch,
    input wire                            holdover,
    input wire [   `MW_NCH*`MW_GEN_W-1:0] ch_gen,
    input wire [`MW_NCH*`MW_WEIGHT_W-1:0] ch_weight,
    input wire [             `MW_NCH-1:0] ch_enable,
    input wire [             `MW_NCH-1:0] ch_lock,

    input  wire [    `MW_CH_W-1:0] ch,
    output reg  [   `MW_GEN_W-1:0] cur_gen,
    output reg  [`MW_WEIGHT_W-1:0] cur_weight,
    output reg                     cur_enable,
    output reg                     cur_lock,

    input  wire                  start,
    input  wire                  txc_seen,
    output wire                  solve_single,
    output wire [  `MW_CH_W-1:0] solve_single_ch,
    output wire                  mark_used,
    output wire [   `MW_NCH-1:0] gen_wrap,
    output wire [   `MW_NCH-1:0] stale,
    output wire [   `MW_NCH-1:0] prev_used,
    output wire [`MW_BIAS_W-1:0] prev_raw,
    output wire                  any_valid,

    input wire                  finish,
    input wire [   `MW_NCH-1:0] used,
    input wire [`MW_TICK_W-1:0] tick,
    input wire [`MW_BIAS_W-1:0] raw,
    input wire [`MW_BIAS_W-1:0] raw_out,
    input wire [`MW_BIAS_W-1:0] bias_out,
    input wire [`MW_BIAS_W-1:0] toffs_new,

    output wire                  sol_done,
    output wire                  sol_valid,
    output wire [`MW_BIAS_W-1:0] sol_bias,
    output wire [`MW_BIAS_W-1:0] sol_raw_bias,
    output wire [`MW_BIAS_W-1:0] sol_toffs,
    output wire [   `MW_NCH-1:0] sol_used,
    output wire [  `MW_CH_W-1:0] sol_count,
    output wire [`MW_TICK_W-1:0] sol_tick
);

  localparam NCH = `MW_NCH;
  localparam GEN_W = `MW_GEN_W;

  integer i;

  // flags of the channel being read
  always @(*) begin
    cur_gen = {GEN_W{1'b0}};
    cur_weight = {`MW_WEIGHT_W{1'b0}};
    cur_enable = 1'b0;
    cur_lock = 1'b0;
    for (i = 0; i < NCH; i = i + 1) begin
      if (ch == i[`MW_CH_W-1:0]) begin
        cur_gen = ch_gen[i*GEN_W+:GEN_W];
        cur_weight = ch_weight[i*`MW_WEIGHT_W+:`MW_WEIGHT_W];
        cur_enable = ch_enable[i];
        cur_lock = ch_lock[i];
      end
    end
  end

  // a generation lower than in the clock before has wrapped, so its tags could
  // match again; the wrap retires what was kept for the channel
  reg [NCH*GEN_W-1:0] gen_d1_reg;
  genvar c;
  generate
    for (c = 0; c < NCH; c = c + 1) begin : g_wrap
      assign gen_wrap[c] = ch_gen[c*GEN_W+:GEN_W] < gen_d1_reg[c*GEN_W+:GEN_W];
    end
  endgenerate

  function [3:0] popcount;
    input [NCH-1:0] bits;
    integer k;
    begin
      popcount = 4'd0;
      for (k = 0; k < NCH; k = k + 1) popcount = popcount + {3'd0, bits[k]};
    end
  endfunction

  reg hold_d1_reg;
  reg mark_reg;
  reg mark_used_reg;
  reg single_reg;
  reg [`MW_CH_W-1:0] single_ch_reg;
  reg solve_single_reg;
  reg [`MW_CH_W-1:0] solve_single_ch_reg;
  reg [NCH-1:0] corr_reg;
  reg [NCH-1:0] wrap_solve_reg;
  reg [NCH-1:0] wrap_kept_reg;
  reg [NCH-1:0] prev_used_reg;
  reg [`MW_BIAS_W-1:0] prev_raw_reg;
  reg any_valid_reg;

  reg done_reg;
  reg valid_out_reg;
  reg [`MW_BIAS_W-1:0] bias_out_reg;
  reg [`MW_BIAS_W-1:0] raw_out_reg;
  reg [`MW_BIAS_W-1:0] toffs_reg;
  reg [NCH-1:0] used_out_reg;
  reg [`MW_CH_W-1:0] count_out_reg;
  reg [`MW_TICK_W-1:0] tick_out_reg;

  wire keep = finish && (used != {NCH{1'b0}});
  wire hold_rise = holdover && !hold_d1_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      gen_d1_reg          <= {(NCH * GEN_W) {1'b0}};
      hold_d1_reg         <= 1'b0;
      mark_reg            <= 1'b0;
      mark_used_reg       <= 1'b0;
      single_reg          <= 1'b0;
      single_ch_reg       <= {`MW_CH_W{1'b0}};
      solve_single_reg    <= 1'b0;
      solve_single_ch_reg <= {`MW_CH_W{1'b0}};
      corr_reg            <= {NCH{1'b0}};
      wrap_solve_reg      <= {NCH{1'b0}};
      wrap_kept_reg       <= {NCH{1'b0}};
      prev_used_reg       <= {NCH{1'b0}};
      prev_raw_reg        <= {`MW_BIAS_W{1'b0}};
      any_valid_reg       <= 1'b0;
      done_reg            <= 1'b0;
      valid_out_reg       <= 1'b0;
      bias_out_reg        <= {`MW_BIAS_W{1'b0}};
      raw_out_reg         <= {`MW_BIAS_W{1'b0}};
      toffs_reg           <= {`MW_BIAS_W{1'b0}};
      used_out_reg        <= {NCH{1'b0}};
      count_out_reg       <= {`MW_CH_W{1'b0}};
      tick_out_reg        <= {`MW_TICK_W{1'b0}};
    end else begin
      gen_d1_reg  <= ch_gen;
      hold_d1_reg <= holdover;
      done_reg    <= finish;

      // mode copies and the holdover mark
      if (edge_stb) begin
        single_reg    <= shd_single;
        single_ch_reg <= shd_single_ch;
      end
      if (hold_rise) begin
        mark_reg <= 1'b1;
      end else if (keep && mark_used_reg) begin
        mark_reg <= 1'b0;
      end
      if (start) begin
        mark_used_reg       <= mark_reg;
        solve_single_reg    <= single_reg;
        solve_single_ch_reg <= single_ch_reg;
      end

      // per-channel marks that keep a channel out of the common set
      if (txc_seen) begin
        corr_reg[ch] <= 1'b1;
      end
      wrap_solve_reg <= (start ? {NCH{1'b0}} : wrap_solve_reg) | gen_wrap;
      wrap_kept_reg  <= wrap_kept_reg | gen_wrap;

      // results, and the values kept for the next epoch
      if (finish) begin
        tick_out_reg <= tick;
        if (keep) begin
          valid_out_reg <= 1'b1;
          raw_out_reg   <= raw_out;
          bias_out_reg  <= bias_out;
          toffs_reg     <= toffs_new;
          used_out_reg  <= used;
          count_out_reg <= popcount(used);
          prev_used_reg <= used;
          prev_raw_reg  <= raw;
          any_valid_reg <= 1'b1;
          corr_reg      <= {NCH{1'b0}};
          wrap_kept_reg <= wrap_solve_reg | gen_wrap;
        end else begin
          valid_out_reg <= 1'b0;
          used_out_reg  <= {NCH{1'b0}};
          count_out_reg <= {`MW_CH_W{1'b0}};
        end
      end
    end
  end

  assign solve_single = solve_single_reg;
  assign solve_single_ch = solve_single_ch_reg;
  assign mark_used = mark_used_reg;
  assign stale = corr_reg | wrap_kept_reg;
  assign prev_used = prev_used_reg;
  assign prev_raw = prev_raw_reg;
  assign any_valid = any_valid_reg;

  assign sol_done = done_reg;
  assign sol_valid = valid_out_reg;
  assign sol_bias = bias_out_reg;
  assign sol_raw_bias = raw_out_reg;
  assign sol_toffs = toffs_reg;
  assign sol_used = used_out_reg;
  assign sol_count = count_out_reg;
  assign sol_tick = tick_out_reg;

endmodule
