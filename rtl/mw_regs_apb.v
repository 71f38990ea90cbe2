`include "mw_defs.vh"

module mw_regs_apb (
    input wire clk,
    input wire rst_n,

    input  wire                  s_apb_psel,
    input  wire                  s_apb_penable,
    input  wire                  s_apb_pwrite,
    // bits 1:0 of the byte address are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`MW_APB_AW-1:0] s_apb_paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [          31:0] s_apb_pwdata,
    output wire [          31:0] s_apb_prdata,
    output wire                  s_apb_pready,
    output wire                  s_apb_pslverr,

    output wire                  capture_read,
    input  wire                  access_error,
    input  wire                  read_waits,
    input  wire [          31:0] read_data,
    input  wire                  read_done,
    input  wire [          31:0] read_done_data,
    output wire                  write_done,
    output wire [`MW_APB_AW-1:0] write_addr,
    output wire [          31:0] write_data
);

  reg                   pready_reg;
  reg                   pslverr_reg;
  reg                   wait_reg;
  reg                   write_reg;
  reg  [`MW_APB_AW-1:0] addr_reg;
  reg  [          31:0] wdata_reg;
  reg  [          31:0] prdata_reg;
  wire                  capture;

  // a transfer is taken in its setup clock, or in its first access clock
  // when the setup clock fell in reset
  assign capture      = rst_n & s_apb_psel & ~pready_reg & ~wait_reg;
  assign capture_read = capture & ~s_apb_pwrite & ~access_error;

  wire hold = capture_read & read_waits;

  always @(posedge clk) begin
    if (!rst_n) begin
      pready_reg  <= 1'b0;
      pslverr_reg <= 1'b0;
      wait_reg    <= 1'b0;
      write_reg   <= 1'b0;
      addr_reg    <= {`MW_APB_AW{1'b0}};
      wdata_reg   <= 32'd0;
      prdata_reg  <= 32'd0;
    end else if (capture) begin
      pready_reg  <= ~hold;
      pslverr_reg <= access_error;
      wait_reg    <= hold;
      write_reg   <= s_apb_pwrite;
      addr_reg    <= {s_apb_paddr[`MW_APB_AW-1:2], 2'b00};
      wdata_reg   <= s_apb_pwdata;
      if (~hold) begin
        prdata_reg <= capture_read ? read_data : 32'd0;
      end
    end else if (wait_reg) begin
      pready_reg <= read_done;
      wait_reg   <= ~read_done;
      if (read_done) begin
        prdata_reg <= read_done_data;
      end
    end else begin
      pready_reg <= 1'b0;
    end
  end

  // pready and pslverr are forced low in the clocks of reset itself
  assign s_apb_pready = pready_reg & rst_n;
  assign s_apb_pslverr = pslverr_reg & pready_reg & rst_n;
  assign s_apb_prdata = prdata_reg;

  assign write_done = pready_reg & rst_n & s_apb_psel & s_apb_penable & write_reg & ~pslverr_reg;
  assign write_addr = addr_reg;
  assign write_data = wdata_reg;

endmodule
