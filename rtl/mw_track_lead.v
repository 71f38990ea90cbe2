`include "mw_defs.vh"

module mw_track_lead #(
    parameter TICK_W = `MW_TICK_W,
    parameter PART_W = 16,
    parameter LEAD_MIN_W = 6
) (
    input wire clk,

    input  wire [TICK_W-1:0] start_tick,
    input  wire [TICK_W-1:0] now,
    output wire              ok
);

  localparam HI_W = TICK_W - 2 * PART_W;

  // first clock: every part for both borrows
  wire [PART_W:0] lo = {1'b0, start_tick[PART_W-1:0]} - {1'b0, now[PART_W-1:0]};
  wire [PART_W:0] mid0 = {1'b0, start_tick[2*PART_W-1:PART_W]} - {1'b0, now[2*PART_W-1:PART_W]};
  wire [PART_W:0] mid1 = {1'b0, start_tick[2*PART_W-1:PART_W]} + {1'b0, ~now[2*PART_W-1:PART_W]};
  wire [HI_W-1:0] hi0 = start_tick[TICK_W-1:2*PART_W] - now[TICK_W-1:2*PART_W];
  wire [HI_W-1:0] hi1 = start_tick[TICK_W-1:2*PART_W] + ~now[TICK_W-1:2*PART_W];

  reg lo_borrow_reg;
  reg lo_high_reg;
  reg [PART_W:0] mid0_reg;
  reg [PART_W:0] mid1_reg;
  reg [HI_W-1:0] hi0_reg;
  reg [HI_W-1:0] hi1_reg;

  always @(posedge clk) begin
    lo_borrow_reg <= lo[PART_W];
    lo_high_reg <= |lo[PART_W-1:LEAD_MIN_W];
    mid0_reg <= mid0;
    mid1_reg <= mid1;
    hi0_reg <= hi0;
    hi1_reg <= hi1;
  end

  // second clock: select by the borrows; mid1 holds the borrow inverted
  wire [PART_W-1:0] mid = lo_borrow_reg ? mid1_reg[PART_W-1:0] : mid0_reg[PART_W-1:0];
  wire mid_borrow = lo_borrow_reg ? !mid1_reg[PART_W] : mid0_reg[PART_W];
  wire [HI_W-1:0] hi = mid_borrow ? hi1_reg : hi0_reg;

  assign ok = !hi[HI_W-1] && ((|hi) || (|mid) || lo_high_reg);

endmodule
