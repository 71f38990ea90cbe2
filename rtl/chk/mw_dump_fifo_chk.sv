`include "mw_defs.vh"

module mw_dump_fifo_chk (
    input logic clk,
    input logic rst_n,

    input logic                        s_rec_valid,
    input logic                        s_rec_first,
    input logic                        s_pop,
    input logic                        s_pop_empty,
    input logic [`MW_FIFO_LEVEL_W-1:0] level,
    input logic [                31:0] drop_count,
    input logic                        drop_evt,
    input logic                        avail_evt,

    input logic                        push,
    input logic                        pop_eff,
    input logic                        ram_write,
    input logic                        ram_read,
    input logic [     `MW_FIFO_AW-1:0] wr_ptr_reg,
    input logic [     `MW_FIFO_AW-1:0] rd_ptr_reg,
    input logic [`MW_FIFO_LEVEL_W-1:0] ram_count_reg,
    input logic                        inflight_reg,
    input logic [                 1:0] out_count_reg
);

  localparam int Depth = `MW_FIFO_DEPTH;

  // reset
  a_fifo_reset :
  assert property (@(posedge clk) !rst_n |=> level == '0 && !drop_evt && !avail_evt);

  // level bounds and bookkeeping
  a_level_max :
  assert property (@(posedge clk) disable iff (!rst_n) level <= Depth);
  a_level_parts :
  assert property (@(posedge clk) disable iff (!rst_n)
      level == ram_count_reg + {{(`MW_FIFO_LEVEL_W - 1) {1'b0}}, inflight_reg} +
               {{(`MW_FIFO_LEVEL_W - 2) {1'b0}}, out_count_reg});
  a_level_step :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> level == $past(
      level
  ) + $past(
      push
  ) - $past(
      pop_eff
  ));
  a_head_ready :
  assert property (@(posedge clk) disable iff (!rst_n) level != '0 |-> out_count_reg != 2'd0);
  a_empty_flag :
  assert property (@(posedge clk) disable iff (!rst_n) s_pop_empty == (level == '0));

  // never over or under
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> level < Depth || pop_eff);
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop_eff |-> level != '0);
  a_pop_empty_nothing :
  assert property (@(posedge clk) disable iff (!rst_n) s_pop && s_pop_empty |-> !pop_eff);

  // ram access
  a_no_read_of_written_word :
  assert property (@(posedge clk) disable iff (!rst_n) ram_read && ram_write |-> rd_ptr_reg != wr_ptr_reg);
  a_ram_read_holds_word :
  assert property (@(posedge clk) disable iff (!rst_n) ram_read |-> ram_count_reg != '0);

  // drops
  a_drop_at_first :
  assert property (@(posedge clk) disable iff (!rst_n) drop_evt |-> $past(
      s_rec_valid && s_rec_first
  ));
  a_drop_count_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> drop_count >= $past(
      drop_count
  ));
  a_avail_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) avail_evt |=> !avail_evt);

  // cover points
  c_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) level == Depth);
  c_record_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) drop_evt);
  c_push_pop_full :
  cover property (@(posedge clk) disable iff (!rst_n) level == Depth && push && pop_eff);
  c_pop_empty :
  cover property (@(posedge clk) disable iff (!rst_n) s_pop && s_pop_empty);

endmodule

bind mw_dump_fifo mw_dump_fifo_chk u_mw_dump_fifo_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_rec_valid  (s_rec_valid),
    .s_rec_first  (s_rec_first),
    .s_pop        (s_pop),
    .s_pop_empty  (s_pop_empty),
    .level        (level),
    .drop_count   (drop_count),
    .drop_evt     (drop_evt),
    .avail_evt    (avail_evt),
    .push         (push),
    .pop_eff      (pop_eff),
    .ram_write    (ram_write),
    .ram_read     (ram_read),
    .wr_ptr_reg   (wr_ptr_reg),
    .rd_ptr_reg   (rd_ptr_reg),
    .ram_count_reg(ram_count_reg),
    .inflight_reg (inflight_reg),
    .out_count_reg(out_count_reg)
);
