`include "mw_defs.vh"

module mw_acq_pass #(
    parameter GROUPS = `MW_ACQ_GROUPS,
    parameter BINS   = `MW_ACQ_BINS
) (
    input wire clk,
    input wire rst_n,

    input wire                       abort_go,
    input wire                       enter_passes,
    input wire                       enter_dwell_passes,
    input wire [               31:0] dopp_base,
    input wire [               31:0] dopp_low,
    input wire [`MW_ACQ_PHASE_W-1:0] prop_half,

    output wire pass_take,
    output wire last_group,

    output wire                       m_pass_valid,
    input  wire                       m_pass_ready,
    output wire [`MW_ACQ_PHASE_W-1:0] m_pass_k0,
    output wire [               31:0] m_pass_word,
    output wire [  `MW_ACQ_BIN_W-1:0] m_pass_tag,
    output wire                       m_pass_first,
    output wire                       m_pass_last,
    output wire                       m_pass_main,
    output wire                       noise_clear,
    output wire                       peak_clear
);

  localparam PHASE_W = `MW_ACQ_PHASE_W;
  localparam BIN_W = `MW_ACQ_BIN_W;
  localparam GROUP_W = 4;
  localparam [31:0] BIN_STEP = `MW_ACQ_BIN_STEP;
  localparam integer LAST_BIN_I = BINS - 1;
  localparam [BIN_W-1:0] LAST_BIN = LAST_BIN_I[BIN_W-1:0];
  localparam integer LAST_GROUP_I = GROUPS - 1;
  localparam [GROUP_W-1:0] LAST_GROUP = LAST_GROUP_I[GROUP_W-1:0];
  localparam [PHASE_W-1:0] GROUP_STRIDE = `MW_ACQ_TAPS;
  localparam [PHASE_W-1:0] CENTRE_TAP = `MW_ACQ_TAPS / 2;
  localparam [PHASE_W-1:0] CENTRE_WRAP = `MW_ACQ_PHASES - `MW_ACQ_TAPS / 2;

  reg pass_valid_reg;
  reg [PHASE_W-1:0] pass_k0_reg;
  reg [31:0] pass_dopp_reg;
  reg [BIN_W-1:0] pass_tag_reg;
  reg pass_first_reg;
  reg pass_last_reg;
  reg pass_main_reg;
  reg [GROUP_W-1:0] pass_group_reg;
  reg noise_clear_reg;
  reg peak_clear_reg;

  assign pass_take  = pass_valid_reg && m_pass_ready;
  assign last_group = pass_group_reg == LAST_GROUP;

  // dwell start phase, centred on the propagated half-chip
  wire [PHASE_W-1:0] dwell_k0 = (prop_half >= CENTRE_TAP) ? prop_half - CENTRE_TAP : prop_half + CENTRE_WRAP;

  always @(posedge clk) begin
    if (!rst_n) begin
      pass_valid_reg  <= 1'b0;
      pass_k0_reg     <= {PHASE_W{1'b0}};
      pass_dopp_reg   <= 32'd0;
      pass_tag_reg    <= {BIN_W{1'b0}};
      pass_first_reg  <= 1'b0;
      pass_last_reg   <= 1'b0;
      pass_main_reg   <= 1'b0;
      pass_group_reg  <= {GROUP_W{1'b0}};
      noise_clear_reg <= 1'b0;
      peak_clear_reg  <= 1'b0;
    end else begin
      noise_clear_reg <= enter_passes;
      peak_clear_reg  <= enter_passes;
      if (abort_go) begin
        pass_valid_reg <= 1'b0;
      end else if (enter_passes) begin
        pass_valid_reg <= 1'b1;
        pass_k0_reg    <= {PHASE_W{1'b0}};
        pass_dopp_reg  <= dopp_base;
        pass_tag_reg   <= {BIN_W{1'b0}};
        pass_first_reg <= 1'b1;
        pass_last_reg  <= BINS == 1;
        pass_main_reg  <= 1'b1;
        pass_group_reg <= {GROUP_W{1'b0}};
      end else if (enter_dwell_passes) begin
        pass_valid_reg <= 1'b1;
        pass_k0_reg    <= dwell_k0;
        pass_dopp_reg  <= dopp_low;
        pass_tag_reg   <= {BIN_W{1'b0}};
        pass_first_reg <= 1'b1;
        pass_last_reg  <= 1'b0;
        pass_main_reg  <= 1'b0;
        pass_group_reg <= {GROUP_W{1'b0}};
      end else if (pass_take) begin
        pass_first_reg <= 1'b0;
        if (!pass_main_reg) begin
          pass_valid_reg <= !pass_last_reg;
          pass_tag_reg   <= pass_tag_reg + 1'b1;
          pass_dopp_reg  <= pass_dopp_reg + BIN_STEP;
          pass_last_reg  <= pass_tag_reg == {{(BIN_W - 1) {1'b0}}, 1'b1};
        end else if (!pass_last_reg) begin
          pass_tag_reg  <= pass_tag_reg + 1'b1;
          pass_dopp_reg <= pass_dopp_reg + BIN_STEP;
          pass_last_reg <= pass_tag_reg + 1'b1 == LAST_BIN;
        end else if (pass_group_reg != LAST_GROUP) begin
          pass_k0_reg    <= pass_k0_reg + GROUP_STRIDE;
          pass_group_reg <= pass_group_reg + 1'b1;
          pass_tag_reg   <= {BIN_W{1'b0}};
          pass_dopp_reg  <= dopp_base;
          pass_first_reg <= 1'b1;
          pass_last_reg  <= BINS == 1;
        end else begin
          pass_valid_reg <= 1'b0;
        end
      end
    end
  end

  assign m_pass_valid = pass_valid_reg && !abort_go;
  assign m_pass_k0    = pass_k0_reg;
  assign m_pass_word  = {pass_dopp_reg[28:0], 3'b000};
  assign m_pass_tag   = pass_tag_reg;
  assign m_pass_first = pass_first_reg;
  assign m_pass_last  = pass_last_reg;
  assign m_pass_main  = pass_main_reg;
  assign noise_clear  = noise_clear_reg;
  assign peak_clear   = peak_clear_reg;

endmodule
