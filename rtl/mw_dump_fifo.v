`include "mw_defs.vh"

module mw_dump_fifo (
    input wire clk,
    input wire rst_n,

    input wire        s_rec_valid,
    input wire        s_rec_first,
    input wire [31:0] s_rec_data,

    input  wire        s_pop,
    output wire        s_pop_empty,
    output wire [31:0] s_pop_data,

    input  wire [`MW_FIFO_LEVEL_W-1:0] cfg_thresh,
    output wire [`MW_FIFO_LEVEL_W-1:0] level,
    output wire [                31:0] drop_count,
    output wire                        drop_evt,
    output wire                        avail_evt
);

  localparam DEPTH = `MW_FIFO_DEPTH;
  localparam AW = `MW_FIFO_AW;
  localparam LW = `MW_FIFO_LEVEL_W;
  localparam [LW-1:0] FULL_LEVEL = DEPTH;
  localparam [LW-1:0] REC_ROOM = `MW_REC_MAX_WORDS;

  reg  [LW-1:0] level_reg;
  reg  [LW-1:0] ram_count_reg;
  reg  [AW-1:0] wr_ptr_reg;
  reg  [AW-1:0] rd_ptr_reg;
  reg           inflight_reg;
  reg  [   1:0] out_count_reg;
  reg  [  31:0] out0_reg;
  reg  [  31:0] out1_reg;
  reg           rec_ok_reg;
  reg  [  31:0] drop_count_reg;
  reg           drop_full_reg;
  reg           drop_evt_reg;
  reg           above_reg;
  reg           avail_evt_reg;
  wire [  31:0] ram_rd_data;

  // admission, whole records only
  wire          pop_eff = s_pop && (out_count_reg != 2'd0);
  wire [LW-1:0] free = FULL_LEVEL - level_reg;
  wire          first_ok = (free >= REC_ROOM) || ((free == REC_ROOM - 9'd1) && pop_eff);
  wire          word_room = (level_reg != FULL_LEVEL) || pop_eff;
  wire          rec_start = s_rec_valid && s_rec_first;
  wire          push = s_rec_valid && (s_rec_first ? first_ok : (rec_ok_reg && word_room));
  wire          drop_now = rec_start && !first_ok;

  // routing: output pair first, ram behind it
  wire [   1:0] base = out_count_reg - {1'b0, pop_eff};
  wire [   1:0] after_arrival = base + {1'b0, inflight_reg};
  wire          bypass = push && (ram_count_reg == {LW{1'b0}}) && (after_arrival != 2'd2);
  wire          ram_write = push && !bypass;
  wire [   1:0] out_next_count = after_arrival + {1'b0, bypass};
  wire          ram_read = (ram_count_reg != {LW{1'b0}}) && (out_next_count != 2'd2);

  reg  [  31:0] slot0;
  reg  [  31:0] slot1;

  always @(*) begin
    slot0 = pop_eff ? out1_reg : out0_reg;
    slot1 = out1_reg;
    if (inflight_reg) begin
      if (base == 2'd0) begin
        slot0 = ram_rd_data;
      end else begin
        slot1 = ram_rd_data;
      end
    end
    if (bypass) begin
      if (after_arrival == 2'd0) begin
        slot0 = s_rec_data;
      end else begin
        slot1 = s_rec_data;
      end
    end
  end

  mw_ram_2p #(
      .DEPTH     (DEPTH),
      .WIDTH     (32),
      .ADDR_WIDTH(AW)
  ) u_ram (
      .clk    (clk),
      .wr_en  (ram_write),
      .wr_addr(wr_ptr_reg),
      .wr_data(s_rec_data),
      .rd_en  (ram_read),
      .rd_addr(rd_ptr_reg),
      .rd_data(ram_rd_data)
  );

  wire [LW-1:0] thresh_eff = (cfg_thresh == {LW{1'b0}}) ? 9'd1 : cfg_thresh;
  wire          at_thresh = level_reg >= thresh_eff;

  always @(posedge clk) begin
    if (!rst_n) begin
      level_reg      <= {LW{1'b0}};
      ram_count_reg  <= {LW{1'b0}};
      wr_ptr_reg     <= {AW{1'b0}};
      rd_ptr_reg     <= {AW{1'b0}};
      inflight_reg   <= 1'b0;
      out_count_reg  <= 2'd0;
      out0_reg       <= 32'd0;
      out1_reg       <= 32'd0;
      rec_ok_reg     <= 1'b0;
      drop_count_reg <= 32'd0;
      drop_full_reg  <= 1'b0;
      drop_evt_reg   <= 1'b0;
      above_reg      <= 1'b0;
      avail_evt_reg  <= 1'b0;
    end else begin
      level_reg <= level_reg + {{(LW - 1) {1'b0}}, push} - {{(LW - 1) {1'b0}}, pop_eff};
      ram_count_reg <= ram_count_reg + {{(LW - 1) {1'b0}}, ram_write} - {{(LW - 1) {1'b0}}, ram_read};
      if (ram_write) begin
        wr_ptr_reg <= wr_ptr_reg + 8'd1;
      end
      if (ram_read) begin
        rd_ptr_reg <= rd_ptr_reg + 8'd1;
      end
      inflight_reg  <= ram_read;
      out_count_reg <= out_next_count;
      out0_reg      <= slot0;
      out1_reg      <= slot1;

      if (rec_start) begin
        rec_ok_reg <= first_ok;
      end
      drop_evt_reg <= drop_now;
      // count in 16-bit halves, the high half stepping when the low one wraps;
      // the saturation flag is set one count ahead so no compare follows the sum
      if (drop_now && !drop_full_reg) begin
        drop_count_reg[15:0] <= drop_count_reg[15:0] + 16'd1;
        if (&drop_count_reg[15:0]) begin
          drop_count_reg[31:16] <= drop_count_reg[31:16] + 16'd1;
        end
        drop_full_reg <= (drop_count_reg == 32'hffff_fffe);
      end

      above_reg     <= at_thresh;
      avail_evt_reg <= at_thresh && !above_reg;
    end
  end

  assign s_pop_empty = (level_reg == {LW{1'b0}});
  assign s_pop_data = (out_count_reg != 2'd0) ? out0_reg : 32'd0;
  assign level = level_reg;
  assign drop_count = drop_count_reg;
  assign drop_evt = drop_evt_reg;
  assign avail_evt = avail_evt_reg;

endmodule
