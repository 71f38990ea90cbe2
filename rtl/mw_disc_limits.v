`include "mw_defs.vh"

module mw_disc_limits (
    input wire clk,
    input wire rst_n,

    input wire [`MW_DAC_W-1:0] cfg_dac_center,
    input wire [`MW_DAC_W-1:0] cfg_dac_min,
    input wire [`MW_DAC_W-1:0] cfg_dac_max,

    output wire [`MW_DAC_W-1:0] center,
    output wire [`MW_DAC_W-1:0] dac_min,
    output wire [`MW_DAC_W-1:0] dac_max,

    input  wire [          95:0] bound_in,
    output wire [`MW_BIAS_W-1:0] bound_out,
    input  wire [          95:0] drift_in,
    output wire [`MW_RATE_W-1:0] drift_out,
    input  wire [          33:0] word,
    output wire                  word_above,
    output wire                  word_below
);

  localparam W = 96;
  localparam LIM_W = `MW_DAC_W + 1;
  localparam WORD_W = 34;

  reg [`MW_DAC_W-1:0] center_reg;
  reg [`MW_DAC_W-1:0] min_reg;
  reg [`MW_DAC_W-1:0] max_reg;
  reg [    LIM_W-1:0] lim_hi_reg;
  reg [    LIM_W-1:0] lim_lo_reg;

  // limits registered, the integrator bound two clocks after a change
  always @(posedge clk) begin
    if (!rst_n) begin
      center_reg <= `MW_RST_DAC_CENTER;
      min_reg    <= `MW_RST_DAC_MIN;
      max_reg    <= `MW_RST_DAC_MAX;
      lim_hi_reg <= {LIM_W{1'b0}};
      lim_lo_reg <= {LIM_W{1'b0}};
    end else begin
      center_reg <= cfg_dac_center;
      min_reg    <= cfg_dac_min;
      max_reg    <= cfg_dac_max;
      lim_hi_reg <= {1'b0, max_reg} - {1'b0, center_reg};
      lim_lo_reg <= {1'b0, min_reg} - {1'b0, center_reg};
    end
  end

  // integrator bound
  wire bound_fits = (bound_in[W-1:53] == {(W - 53) {bound_in[53]}});
  wire [21:0] bound_top = bound_in[53:32];
  wire [21:0] lim_hi_ext = {lim_hi_reg[LIM_W-1], lim_hi_reg};
  wire [21:0] lim_lo_ext = {lim_lo_reg[LIM_W-1], lim_lo_reg};
  wire bound_above = bound_fits ? (($signed(
      bound_top
  ) > $signed(
      lim_hi_ext
  )) || ((bound_top == lim_hi_ext) && (bound_in[31:0] != 32'd0))) : !bound_in[W-1];
  wire bound_below = bound_fits ? ($signed(bound_top) < $signed(lim_lo_ext)) : bound_in[W-1];
  assign bound_out = bound_above ? {{(32 - LIM_W) {lim_hi_reg[LIM_W-1]}}, lim_hi_reg, 32'd0} :
      bound_below ? {{(32 - LIM_W) {lim_lo_reg[LIM_W-1]}}, lim_lo_reg, 32'd0} : bound_in[63:0];

  // drift clamp
  wire drift_above = !drift_in[W-1] && (drift_in[W-1:52] != {(W - 52) {1'b0}});
  wire drift_below = drift_in[W-1] && !((drift_in[W-1:52] == {(W - 52) {1'b1}}) &&
      (drift_in[51:0] != 52'd0));
  assign drift_out = drift_above ? {12'd0, {52{1'b1}}} :
      drift_below ? {{12{1'b1}}, 51'd0, 1'b1} : drift_in[63:0];

  // dac word against the limits
  wire [WORD_W-1:0] dac_max_ext = {{(WORD_W - `MW_DAC_W) {1'b0}}, max_reg};
  wire [WORD_W-1:0] dac_min_ext = {{(WORD_W - `MW_DAC_W) {1'b0}}, min_reg};
  assign word_above = $signed(word) > $signed(dac_max_ext);
  assign word_below = $signed(word) < $signed(dac_min_ext);

  assign center = center_reg;
  assign dac_min = min_reg;
  assign dac_max = max_reg;

endmodule
