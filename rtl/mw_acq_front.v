`include "mw_defs.vh"

module mw_acq_front (
    input wire clk,
    input wire rst_n,

    input wire       fe_valid,
    input wire       fe_first,
    input wire [1:0] fe_data,

    input wire [31:0] cfg_if,
    input wire [`MW_ACQ_SCALE_W-1:0] cfg_scale,

    output wire                     dec_valid,
    output wire [`MW_ACQ_SMP_W-1:0] dec_i,
    output wire [`MW_ACQ_SMP_W-1:0] dec_q
);

  localparam SW = `MW_ACQ_SMP_W;
  localparam ROT_W = 6;
  localparam SUM_W = 9;
  localparam RND_W = SUM_W + 1;
  localparam signed [RND_W-1:0] SAT_HI = `MW_ACQ_SMP_MAX;
  localparam signed [RND_W-1:0] SAT_LO = -`MW_ACQ_SMP_MAX;

  reg        [     31:0] phase_reg;
  reg        [      2:0] slot_reg;

  reg                    rot_valid_reg;
  reg                    rot_start_reg;
  reg                    rot_end_reg;
  reg signed [ROT_W-1:0] rot_i_reg;
  reg signed [ROT_W-1:0] rot_q_reg;

  reg signed [SUM_W-1:0] acc_i_reg;
  reg signed [SUM_W-1:0] acc_q_reg;
  reg                    sum_valid_reg;
  reg signed [SUM_W-1:0] sum_i_reg;
  reg signed [SUM_W-1:0] sum_q_reg;

  reg                    dec_valid_reg;
  reg        [   SW-1:0] dec_i_reg;
  reg        [   SW-1:0] dec_q_reg;

  // carrier nco and decimator slot, both restart at the first sample
  wire       [     31:0] phase = fe_first ? 32'd0 : phase_reg;
  wire       [      2:0] slot = fe_first ? 3'd0 : slot_reg;

  // rotation table
  wire       [      3:0] tab_cos;
  wire       [      3:0] tab_sin;

  mw_acq_rotation u_rotation (
      .index    (phase[31:28]),
      .cos_value(tab_cos),
      .sin_value(tab_sin)
  );

  // sample value +1, +3, -1, -3 and rotation
  wire        [ROT_W-1:0] smp_mag = fe_data[0] ? 6'd3 : 6'd1;
  wire signed [ROT_W-1:0] smp = fe_data[1] ? -$signed(smp_mag) : $signed(smp_mag);
  wire signed [ROT_W-1:0] cos_ext = {{(ROT_W - 4) {tab_cos[3]}}, tab_cos};
  wire signed [ROT_W-1:0] sin_ext = {{(ROT_W - 4) {tab_sin[3]}}, tab_sin};
  wire signed [ROT_W-1:0] rot_i = smp * cos_ext;
  // exp(-j phi) takes the sine negated
  wire signed [ROT_W-1:0] rot_q = -(smp * sin_ext);

  // integrate and dump over eight samples
  wire signed [SUM_W-1:0] rot_i_ext = {{(SUM_W - ROT_W) {rot_i_reg[ROT_W-1]}}, rot_i_reg};
  wire signed [SUM_W-1:0] rot_q_ext = {{(SUM_W - ROT_W) {rot_q_reg[ROT_W-1]}}, rot_q_reg};
  wire signed [SUM_W-1:0] sum_i = (rot_start_reg ? {SUM_W{1'b0}} : acc_i_reg) + rot_i_ext;
  wire signed [SUM_W-1:0] sum_q = (rot_start_reg ? {SUM_W{1'b0}} : acc_q_reg) + rot_q_ext;

  // quantizer: round half up at the host shift, then clamp to +-7
  wire        [RND_W-1:0] scale_one = {{(RND_W - 1) {1'b0}}, 1'b1} << cfg_scale;
  wire        [RND_W-1:0] scale_half = scale_one >> 1;
  wire signed [RND_W-1:0] rnd_i = {sum_i_reg[SUM_W-1], sum_i_reg} + $signed(scale_half);
  wire signed [RND_W-1:0] rnd_q = {sum_q_reg[SUM_W-1], sum_q_reg} + $signed(scale_half);
  wire signed [RND_W-1:0] shr_i = rnd_i >>> cfg_scale;
  wire signed [RND_W-1:0] shr_q = rnd_q >>> cfg_scale;

  function [SW-1:0] sat7;
    input signed [RND_W-1:0] x;
    begin
      if (x > SAT_HI) begin
        sat7 = SAT_HI[SW-1:0];
      end else if (x < SAT_LO) begin
        sat7 = SAT_LO[SW-1:0];
      end else begin
        sat7 = x[SW-1:0];
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg     <= 32'd0;
      slot_reg      <= 3'd0;
      rot_valid_reg <= 1'b0;
      rot_start_reg <= 1'b0;
      rot_end_reg   <= 1'b0;
      sum_valid_reg <= 1'b0;
      dec_valid_reg <= 1'b0;
      dec_i_reg     <= {SW{1'b0}};
      dec_q_reg     <= {SW{1'b0}};
    end else begin
      if (fe_valid) begin
        phase_reg <= phase + cfg_if;
        slot_reg  <= slot + 3'd1;
      end
      rot_valid_reg <= fe_valid;
      rot_start_reg <= slot == 3'd0;
      rot_end_reg   <= slot == 3'd7;

      sum_valid_reg <= rot_valid_reg && rot_end_reg;

      dec_valid_reg <= sum_valid_reg;
      if (sum_valid_reg) begin
        dec_i_reg <= sat7(shr_i);
        dec_q_reg <= sat7(shr_q);
      end
    end
  end

  always @(posedge clk) begin
    if (fe_valid) begin
      rot_i_reg <= rot_i;
      rot_q_reg <= rot_q;
    end
    if (rot_valid_reg) begin
      acc_i_reg <= sum_i;
      acc_q_reg <= sum_q;
      if (rot_end_reg) begin
        sum_i_reg <= sum_i;
        sum_q_reg <= sum_q;
      end
    end
  end

  assign dec_valid = dec_valid_reg;
  assign dec_i = dec_i_reg;
  assign dec_q = dec_q_reg;

endmodule
