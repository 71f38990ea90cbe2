`include "mw_defs.vh"

module mw_acq_search_chk #(
    parameter int MS = `MW_ACQ_MS
) (
    input logic clk,
    input logic rst_n,

    input logic                       abort,
    input logic                       s_pass_valid,
    input logic                       s_pass_ready,
    input logic                       ram_rd,
    input logic [`MW_ACQ_CAPT_AW-1:0] ram_addr,
    input logic                       dump_valid,
    input logic                       dump_ms_first,
    input logic                       dump_ms_last,
    input logic                       busy,

    input logic                       active_reg,
    input logic [               13:0] t_reg,
    input logic                       b_valid_reg,
    input logic [`MW_ACQ_PHASE_W-1:0] pos_reg,
    input logic [               31:0] psi_reg
);

  localparam int MsSamples = `MW_ACQ_MS_SAMPLES;
  localparam int Samples = MsSamples * MS;
  localparam int Words = (Samples + 7) / 8;
  localparam int Taps = `MW_ACQ_TAPS;

  logic        take;
  logic [15:0] stream_reg;
  logic [15:0] since_dump_reg;
  logic [ 2:0] dumps_reg;
  logic [10:0] reads_reg;
  logic        dumped_reg;

  assign take = s_pass_valid && s_pass_ready;

  // stream clocks, dumps and reads of the pass in progress
  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      stream_reg     <= '0;
      dumps_reg      <= '0;
      reads_reg      <= '0;
      since_dump_reg <= '0;
      dumped_reg     <= 1'b0;
    end else begin
      if (take) begin
        stream_reg <= '0;
        reads_reg  <= '0;
      end else begin
        if (b_valid_reg) stream_reg <= stream_reg + 16'd1;
        if (ram_rd) reads_reg <= reads_reg + 11'd1;
      end
      if (dump_valid) begin
        since_dump_reg <= 16'd1;
        dumped_reg     <= 1'b1;
        dumps_reg      <= dump_ms_last ? 3'd0 : dumps_reg + 3'd1;
      end else if (since_dump_reg != 16'hffff) begin
        since_dump_reg <= since_dump_reg + 16'd1;
      end
    end
  end

  // reset and abort
  a_search_reset :
  assert property (@(posedge clk) !rst_n |=> !busy && !dump_valid && !ram_rd);
  a_abort_idle :
  assert property (@(posedge clk) disable iff (!rst_n) abort |=> !busy && !dump_valid && !ram_rd);
  a_no_take_in_abort :
  assert property (@(posedge clk) disable iff (!rst_n) abort |-> !s_pass_ready);

  // a pass is taken only when the previous one streams its last sample
  a_take_at_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_pass_ready && active_reg |-> t_reg == 14'(Taps - 1 + Samples));
  a_take_starts :
  assert property (@(posedge clk) disable iff (!rst_n)
      take |=> active_reg && t_reg == '0 && psi_reg == '0);

  // taps load in the first clocks, then one sample a clock
  a_stream_after_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_valid_reg |-> active_reg && t_reg >= 14'(Taps));
  a_stream_position :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_valid_reg |-> 32'(pos_reg) == 32'(stream_reg) % MsSamples);

  // one dump per millisecond of stream, none lost, none extra
  a_dump_per_ms :
  assert property (@(posedge clk) disable iff (!rst_n || abort) $past(
      rst_n && !abort
  ) |-> dump_valid == $past(
      b_valid_reg && (32'(stream_reg) % MsSamples == MsSamples - 1)
  ));
  a_dump_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) dump_valid && dumped_reg |-> since_dump_reg >= 16'(MsSamples));
  a_dump_ms_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      dump_valid |-> dump_ms_first == (dumps_reg == '0) && dump_ms_last == (32'(dumps_reg) == MS - 1));
  a_busy_with_dump :
  assert property (@(posedge clk) disable iff (!rst_n) dump_valid |-> busy);

  // capture reads cover the capture once a pass
  a_read_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_rd |-> active_reg && 32'(ram_addr) == 32'(reads_reg) && 32'(reads_reg) < Words);

endmodule

bind mw_acq_search mw_acq_search_chk #(
    .MS(MS)
) u_mw_acq_search_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .abort        (abort),
    .s_pass_valid (s_pass_valid),
    .s_pass_ready (s_pass_ready),
    .ram_rd       (ram_rd),
    .ram_addr     (ram_addr),
    .dump_valid   (dump_valid),
    .dump_ms_first(dump_ms_first),
    .dump_ms_last (dump_ms_last),
    .busy         (busy),
    .active_reg   (active_reg),
    .t_reg        (t_reg),
    .b_valid_reg  (b_valid_reg),
    .pos_reg      (pos_reg),
    .psi_reg      (psi_reg)
);
