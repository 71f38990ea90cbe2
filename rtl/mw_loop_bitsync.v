`include "mw_defs.vh"

module mw_loop_bitsync #(
    parameter STATE_W = 226
) (
    input wire clk,

    input wire [`MW_LSTEP_W-1:0] step,
    input wire                   start,
    input wire                   seed,
    input wire                   restart,
    input wire                   locked_start,

    input  wire [STATE_W-1:0] state_in,
    output wire [STATE_W-1:0] state_out,

    input wire [7:0] bitsync_n,

    input wire signed [`MW_ACC_W-1:0] dump_ip,
    input wire signed [`MW_ACC_W-1:0] dump_qp,
    input wire                        ip_prev_sign,
    input wire                        prev_valid,

    output wire        [ 4:0] ms,
    output wire        [ 4:0] block_last,
    output wire               declared,
    output wire               bitsync,
    output wire               nav_push,
    output wire signed [22:0] nav_i,
    output wire signed [22:0] nav_q
);

  localparam ACC_W = `MW_ACC_W;
  localparam COUNT_W = 8;
  localparam MS_W = 5;
  localparam BINS = 20;
  localparam HIST_W = BINS * COUNT_W;
  localparam NAV_W = 23;
  localparam FIELDS_W = MS_W + HIST_W + COUNT_W + MS_W + 1 + 2 * NAV_W + 1;
  localparam [MS_W-1:0] LAST_MS = 5'd19;

  generate
    if (STATE_W != FIELDS_W) begin : g_state_width
      // a state width that does not match the fields stops elaboration on purpose
      mw_loop_bitsync_state_width_mismatch u_mismatch ();
    end
  endgenerate

  // stored state as read
  wire [MS_W-1:0] in_ms;
  wire [HIST_W-1:0] in_hist;
  wire [COUNT_W-1:0] in_hmax;
  wire [MS_W-1:0] in_hbin;
  wire in_bitsync;
  wire [NAV_W-1:0] in_nav_i;
  wire [NAV_W-1:0] in_nav_q;
  wire in_nav_on;

  assign {in_ms, in_hist, in_hmax, in_hbin, in_bitsync, in_nav_i, in_nav_q, in_nav_on} = state_in;

  // bit phase, histogram and navigation sums
  reg [MS_W-1:0] ms_reg;
  reg [HIST_W-1:0] hist_reg;
  reg [COUNT_W-1:0] hmax_reg;
  reg [MS_W-1:0] hbin_reg;
  reg bitsync_reg;
  reg bitsync_start_reg;
  reg signed [NAV_W-1:0] nav_i_reg;
  reg signed [NAV_W-1:0] nav_q_reg;
  reg nav_on_reg;
  reg declared_reg;
  reg nav_push_reg;

  // a gap in the dumps restarts the search for the bit edge
  wire clear = seed || restart;

  // bit-edge histogram
  wire sign_change = dump_ip[ACC_W-1] ^ ip_prev_sign;
  wire hist_update = locked_start && prev_valid && !bitsync_start_reg && sign_change;
  reg [COUNT_W-1:0] hist_count;
  integer bin;
  always @(*) begin
    hist_count = {COUNT_W{1'b0}};
    for (bin = 0; bin < BINS; bin = bin + 1) begin
      if (ms_reg == bin[MS_W-1:0]) hist_count = hist_reg[bin*COUNT_W+:COUNT_W];
    end
  end
  wire [COUNT_W-1:0] hist_next = hist_count + 1'b1;
  reg  [ HIST_W-1:0] hist_written;
  always @(*) begin
    hist_written = hist_reg;
    for (bin = 0; bin < BINS; bin = bin + 1) begin
      if (ms_reg == bin[MS_W-1:0]) hist_written[bin*COUNT_W+:COUNT_W] = hist_next;
    end
  end
  wire [COUNT_W-1:0] hmax_next = (hist_next > hmax_reg) ? hist_next : hmax_reg;
  wire [MS_W-1:0] bit_last = (hbin_reg == {MS_W{1'b0}}) ? LAST_MS : hbin_reg - 1'b1;

  always @(posedge clk) begin
    case (step)
      `MW_LSTEP_IDLE: begin
        if (start) begin
          bitsync_start_reg <= !clear && in_bitsync;
          declared_reg <= 1'b0;
          nav_push_reg <= 1'b0;
          ms_reg <= seed ? {MS_W{1'b0}} : in_ms;
          hist_reg <= clear ? {HIST_W{1'b0}} : in_hist;
          hmax_reg <= clear ? {COUNT_W{1'b0}} : in_hmax;
          hbin_reg <= clear ? {MS_W{1'b0}} : in_hbin;
          bitsync_reg <= !clear && in_bitsync;
          nav_i_reg <= clear ? {NAV_W{1'b0}} : in_nav_i;
          nav_q_reg <= clear ? {NAV_W{1'b0}} : in_nav_q;
          nav_on_reg <= !clear && in_nav_on;
        end
      end

      // bit sync and navigation sums
      `MW_LSTEP_BITSYNC: begin
        if (hist_update) begin
          hist_reg <= hist_written;
          hmax_reg <= hmax_next;
          if (hist_next > hmax_reg) hbin_reg <= ms_reg;
          if (hmax_next >= bitsync_n) begin
            bitsync_reg  <= 1'b1;
            declared_reg <= 1'b1;
          end
        end
        if (bitsync_start_reg) begin
          if (ms_reg == hbin_reg) begin
            nav_i_reg  <= {{(NAV_W - ACC_W) {dump_ip[ACC_W-1]}}, dump_ip};
            nav_q_reg  <= {{(NAV_W - ACC_W) {dump_qp[ACC_W-1]}}, dump_qp};
            nav_on_reg <= 1'b1;
          end else if (nav_on_reg) begin
            nav_i_reg <= nav_i_reg + {{(NAV_W - ACC_W) {dump_ip[ACC_W-1]}}, dump_ip};
            nav_q_reg <= nav_q_reg + {{(NAV_W - ACC_W) {dump_qp[ACC_W-1]}}, dump_qp};
          end
        end
        nav_push_reg <= bitsync_start_reg && nav_on_reg && (ms_reg == bit_last);
      end

      // end of the dump
      `MW_LSTEP_FINISH: ms_reg <= (ms_reg == LAST_MS) ? {MS_W{1'b0}} : ms_reg + 1'b1;
      default: ;
    endcase
  end

  assign state_out = {
    ms_reg, hist_reg, hmax_reg, hbin_reg, bitsync_reg, nav_i_reg, nav_q_reg, nav_on_reg
  };
  assign ms = ms_reg;
  assign block_last = bitsync_start_reg ? bit_last : LAST_MS;
  assign declared = declared_reg;
  assign bitsync = bitsync_reg;
  assign nav_push = nav_push_reg;
  assign nav_i = nav_i_reg;
  assign nav_q = nav_q_reg;

endmodule
