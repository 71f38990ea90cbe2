`include "mw_defs.vh"

module mw_sol_pred (
    input wire clk,
    input wire rst_n,

    input  wire                        s_pred_wr,
    input  wire [        `MW_CH_W-1:0] s_pred_ch,
    input  wire [`MW_PRED_FIELD_W-1:0] s_pred_field,
    input  wire [                31:0] s_pred_wdata,
    input  wire                        s_pred_commit,
    input  wire [        `MW_CH_W-1:0] s_pred_commit_ch,
    input  wire [        `MW_CH_W-1:0] s_pred_rd_ch,
    input  wire [`MW_PRED_FIELD_W-1:0] s_pred_rd_field,
    output reg  [                31:0] s_pred_rdata,
    output wire [         `MW_NCH-1:0] pred_committed,

    input wire                         apply,
    input wire [`MW_NCH*`MW_GEN_W-1:0] ch_gen,
    input wire [          `MW_NCH-1:0] gen_wrap,

    input  wire [     `MW_CH_W-1:0] sel_ch,
    output wire                     sel_valid,
    output wire [    `MW_GEN_W-1:0] sel_gen,
    output wire [`MW_PRED_C0_W-1:0] sel_c0,
    output wire [`MW_PRED_C1_W-1:0] sel_c1,
    output wire [`MW_PRED_C2_W-1:0] sel_c2,
    output wire [   `MW_TICK_W-1:0] sel_tref
);

  integer i;

  // staging and active sets
  reg [`MW_PRED_C0_W-1:0] stage_c0_reg[0:`MW_NCH-1];
  reg [`MW_PRED_C1_W-1:0] stage_c1_reg[0:`MW_NCH-1];
  reg [`MW_PRED_C2_W-1:0] stage_c2_reg[0:`MW_NCH-1];
  reg [`MW_TICK_W-1:0] stage_tref_reg[0:`MW_NCH-1];
  reg [`MW_PRED_C0_W-1:0] act_c0_reg[0:`MW_NCH-1];
  reg [`MW_PRED_C1_W-1:0] act_c1_reg[0:`MW_NCH-1];
  reg [`MW_PRED_C2_W-1:0] act_c2_reg[0:`MW_NCH-1];
  reg [`MW_TICK_W-1:0] act_tref_reg[0:`MW_NCH-1];
  reg [`MW_GEN_W-1:0] act_gen_reg[0:`MW_NCH-1];
  reg [`MW_NCH-1:0] act_valid_reg;

  // commits of the two clocks before apply wait for the next epoch, so a start
  // written with the commit has advanced the generation before the copy
  reg [`MW_NCH-1:0] recent_reg;
  reg [`MW_NCH-1:0] recent2_reg;
  reg [`MW_NCH-1:0] older_reg;

  wire [`MW_NCH-1:0] commit_now = s_pred_commit ? ({{(`MW_NCH - 1) {1'b0}}, 1'b1} << s_pred_commit_ch) :
      {`MW_NCH{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < `MW_NCH; i = i + 1) begin
        stage_c0_reg[i]   <= {`MW_PRED_C0_W{1'b0}};
        stage_c1_reg[i]   <= {`MW_PRED_C1_W{1'b0}};
        stage_c2_reg[i]   <= {`MW_PRED_C2_W{1'b0}};
        stage_tref_reg[i] <= {`MW_TICK_W{1'b0}};
        act_c0_reg[i]     <= {`MW_PRED_C0_W{1'b0}};
        act_c1_reg[i]     <= {`MW_PRED_C1_W{1'b0}};
        act_c2_reg[i]     <= {`MW_PRED_C2_W{1'b0}};
        act_tref_reg[i]   <= {`MW_TICK_W{1'b0}};
        act_gen_reg[i]    <= {`MW_GEN_W{1'b0}};
      end
      act_valid_reg <= {`MW_NCH{1'b0}};
      recent_reg    <= {`MW_NCH{1'b0}};
      recent2_reg   <= {`MW_NCH{1'b0}};
      older_reg     <= {`MW_NCH{1'b0}};
    end else begin
      recent_reg <= commit_now;
      recent2_reg <= recent_reg;
      act_valid_reg <= act_valid_reg & ~gen_wrap;
      if (apply) begin
        older_reg <= recent_reg | recent2_reg;
        for (i = 0; i < `MW_NCH; i = i + 1) begin
          if (older_reg[i]) begin
            act_c0_reg[i]    <= stage_c0_reg[i];
            act_c1_reg[i]    <= stage_c1_reg[i];
            act_c2_reg[i]    <= stage_c2_reg[i];
            act_tref_reg[i]  <= stage_tref_reg[i];
            act_gen_reg[i]   <= ch_gen[i*`MW_GEN_W+:`MW_GEN_W];
            act_valid_reg[i] <= 1'b1;
          end
        end
      end else begin
        older_reg <= older_reg | recent2_reg;
      end

      if (s_pred_wr && (s_pred_ch < `MW_NCH)) begin
        case (s_pred_field)
          `MW_PRED_C0_LO: stage_c0_reg[s_pred_ch][31:0] <= s_pred_wdata;
          `MW_PRED_C0_HI: stage_c0_reg[s_pred_ch][63:32] <= s_pred_wdata;
          `MW_PRED_C1: stage_c1_reg[s_pred_ch] <= s_pred_wdata;
          `MW_PRED_C2: stage_c2_reg[s_pred_ch] <= s_pred_wdata;
          `MW_PRED_TREF_LO: stage_tref_reg[s_pred_ch][31:0] <= s_pred_wdata;
          `MW_PRED_TREF_HI: stage_tref_reg[s_pred_ch][47:32] <= s_pred_wdata[15:0];
          default: begin
          end
        endcase
      end
    end
  end

  // host read of the staging set
  always @* begin
    s_pred_rdata = 32'd0;
    if (s_pred_rd_ch < `MW_NCH) begin
      case (s_pred_rd_field)
        `MW_PRED_C0_LO: s_pred_rdata = stage_c0_reg[s_pred_rd_ch][31:0];
        `MW_PRED_C0_HI: s_pred_rdata = stage_c0_reg[s_pred_rd_ch][63:32];
        `MW_PRED_C1: s_pred_rdata = stage_c1_reg[s_pred_rd_ch];
        `MW_PRED_C2: s_pred_rdata = stage_c2_reg[s_pred_rd_ch];
        `MW_PRED_TREF_LO: s_pred_rdata = stage_tref_reg[s_pred_rd_ch][31:0];
        `MW_PRED_TREF_HI: s_pred_rdata = {16'd0, stage_tref_reg[s_pred_rd_ch][47:32]};
        default: s_pred_rdata = 32'd0;
      endcase
    end
  end

  genvar c;
  generate
    for (c = 0; c < `MW_NCH; c = c + 1) begin : g_committed
      assign pred_committed[c] = act_valid_reg[c] &&
          (act_gen_reg[c] == ch_gen[c*`MW_GEN_W+:`MW_GEN_W]);
    end
  endgenerate

  // active set of the channel being solved
  assign sel_valid = (sel_ch < `MW_NCH) && act_valid_reg[sel_ch];
  assign sel_gen   = (sel_ch < `MW_NCH) ? act_gen_reg[sel_ch] : {`MW_GEN_W{1'b0}};
  assign sel_c0    = (sel_ch < `MW_NCH) ? act_c0_reg[sel_ch] : {`MW_PRED_C0_W{1'b0}};
  assign sel_c1    = (sel_ch < `MW_NCH) ? act_c1_reg[sel_ch] : {`MW_PRED_C1_W{1'b0}};
  assign sel_c2    = (sel_ch < `MW_NCH) ? act_c2_reg[sel_ch] : {`MW_PRED_C2_W{1'b0}};
  assign sel_tref  = (sel_ch < `MW_NCH) ? act_tref_reg[sel_ch] : {`MW_TICK_W{1'b0}};

endmodule
