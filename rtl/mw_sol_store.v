`include "mw_defs.vh"

module mw_sol_store (
    input wire clk,
    input wire rst_n,

    input  wire [    `MW_CH_W-1:0] ch,
    output wire [  `MW_BIAS_W-1:0] res_this,
    output wire [  `MW_BIAS_W-1:0] prev_this,
    output wire [`MW_WEIGHT_W-1:0] weight_this,

    input wire                    meas_write,
    input wire                    measured,
    input wire [   `MW_GEN_W-1:0] gen_in,
    input wire [`MW_WEIGHT_W-1:0] weight_in,
    input wire                    res_write,
    input wire [  `MW_BIAS_W-1:0] res_in,

    input wire                  fix,
    input wire                  keep,
    input wire [`MW_STEP_W-1:0] win,

    input  wire [`MW_NCH-1:0] meas,
    input  wire [`MW_NCH-1:0] elig,
    input  wire [`MW_NCH-1:0] used,
    input  wire [`MW_NCH-1:0] prev_used,
    output reg  [`MW_NCH-1:0] below,
    output reg  [`MW_NCH-1:0] common,
    output reg  [`MW_NCH-1:0] moved,

    input  wire [  `MW_CH_W-1:0] rd_ch,
    output wire [`MW_BIAS_W-1:0] rd_data
);

  localparam NCH = `MW_NCH;

  integer                    i;

  // results of the epoch, and those kept from the last valid one
  reg     [  `MW_BIAS_W-1:0] res_reg        [0:NCH-1];
  reg     [`MW_WEIGHT_W-1:0] weight_reg     [0:NCH-1];
  reg     [   `MW_GEN_W-1:0] gen_reg        [0:NCH-1];
  reg     [  `MW_BIAS_W-1:0] prev_res_reg   [0:NCH-1];
  reg     [   `MW_GEN_W-1:0] prev_gen_reg   [0:NCH-1];
  reg     [`MW_WEIGHT_W-1:0] prev_weight_reg[0:NCH-1];

  // residuals moved by the steps of the epoch
  wire    [  `MW_STEP_W-1:0] res_fix        [0:NCH-1];

  genvar channel;
  generate
    for (channel = 0; channel < NCH; channel = channel + 1) begin : g_fix
      assign res_fix[channel] = res_reg[channel][63:32] + win;
    end
  endgenerate

  // channels ranked below the one at ch, all compared at once
  always @* begin
    for (i = 0; i < NCH; i = i + 1) begin
      below[i] = elig[i] &&
          (($signed(res_reg[i][63:32]) < $signed(res_this[63:32])) ||
           ((res_reg[i][63:32] == res_this[63:32]) && (res_reg[i][31:0] < res_this[31:0])) ||
           ((res_reg[i] == res_this) && (i < ch)));
    end
  end

  // channels used at both epochs with the same generation
  always @* begin
    for (i = 0; i < NCH; i = i + 1) begin
      common[i] = used[i] && prev_used[i] && (prev_gen_reg[i] == gen_reg[i]);
      moved[i]  = (prev_weight_reg[i] != weight_reg[i]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < NCH; i = i + 1) begin
        res_reg[i]         <= {`MW_BIAS_W{1'b0}};
        weight_reg[i]      <= {`MW_WEIGHT_W{1'b0}};
        gen_reg[i]         <= {`MW_GEN_W{1'b0}};
        prev_res_reg[i]    <= {`MW_BIAS_W{1'b0}};
        prev_gen_reg[i]    <= {`MW_GEN_W{1'b0}};
        prev_weight_reg[i] <= {`MW_WEIGHT_W{1'b0}};
      end
    end else begin
      if (meas_write) begin
        gen_reg[ch]    <= gen_in;
        weight_reg[ch] <= weight_in;
        if (!measured) begin
          res_reg[ch] <= {`MW_BIAS_W{1'b0}};
        end
      end
      if (res_write) begin
        res_reg[ch] <= res_in;
      end
      if (fix) begin
        for (i = 0; i < NCH; i = i + 1) begin
          if (meas[i]) begin
            res_reg[i][63:32] <= res_fix[i];
          end
        end
      end
      if (keep) begin
        for (i = 0; i < NCH; i = i + 1) begin
          prev_res_reg[i] <= res_reg[i];
          prev_gen_reg[i] <= gen_reg[i];
          prev_weight_reg[i] <= weight_reg[i];
        end
      end
    end
  end

  assign res_this    = (ch < NCH) ? res_reg[ch] : {`MW_BIAS_W{1'b0}};
  assign prev_this   = (ch < NCH) ? prev_res_reg[ch] : {`MW_BIAS_W{1'b0}};
  assign weight_this = (ch < NCH) ? weight_reg[ch] : {`MW_WEIGHT_W{1'b0}};
  assign rd_data     = (rd_ch < NCH) ? res_reg[rd_ch] : {`MW_BIAS_W{1'b0}};

endmodule
