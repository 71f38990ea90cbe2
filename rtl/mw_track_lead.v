`include "mw_defs.vh"

module mw_track_lead #(
    parameter TICK_W = `MW_TICK_W,
    parameter LEAD_MIN_W = 6
) (
    input wire clk,

    input  wire [TICK_W-1:0] start_tick,
    input  wire [TICK_W-1:0] now,
    output wire              ok
);

  reg [TICK_W-1:0] lead_reg;

  always @(posedge clk) begin
    lead_reg <= start_tick - now;
  end

  // at least 2^LEAD_MIN_W ticks ahead, read as signed
  assign ok = !lead_reg[TICK_W-1] && (lead_reg[TICK_W-2:LEAD_MIN_W] != {(TICK_W - 1 - LEAD_MIN_W) {1'b0}});

endmodule
