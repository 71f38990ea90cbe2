`include "mw_defs.vh"

module mw_acq_peak #(
    parameter K = (`MW_ACQ_GROUPS == 16) ? `MW_ACQ_PHASES : `MW_ACQ_TAPS * `MW_ACQ_GROUPS
) (
    input wire clk,
    input wire rst_n,

    input wire clear,

    input wire                      s_valid,
    input wire [ `MW_ACQ_PHASE_W:0] s_phase,
    input wire [`MW_ACQ_CELL_W-1:0] s_value,
    input wire [ `MW_ACQ_BIN_W-1:0] s_tag,

    output wire                       done,
    output wire [ `MW_ACQ_CELL_W-1:0] peak_value,
    output wire [`MW_ACQ_PHASE_W-1:0] peak_phase,
    output wire [  `MW_ACQ_BIN_W-1:0] peak_bin,
    output wire [ `MW_ACQ_CELL_W-1:0] second_value
);

  localparam PHASE_W = `MW_ACQ_PHASE_W;
  localparam CELL_W = `MW_ACQ_CELL_W;
  localparam BIN_W = `MW_ACQ_BIN_W;
  localparam [PHASE_W:0] LAST = K - 1;
  localparam [PHASE_W:0] ZERO_FAR_LAST = K - 3;
  localparam [PHASE_W:0] ONE_FAR_LAST = K - 2;
  localparam [PHASE_W-1:0] NEAR = 2;

  // phases 0 and 1 are kept apart, because their distance to a late peak
  // is known only at the end
  reg  [ CELL_W-1:0] zero_value_reg;
  reg  [  BIN_W-1:0] zero_tag_reg;
  reg  [ CELL_W-1:0] one_value_reg;
  reg  [  BIN_W-1:0] one_tag_reg;

  // peak and second peak over phases 2 to K-1
  reg                lin_have_reg;
  reg  [ CELL_W-1:0] lin_peak_reg;
  reg  [PHASE_W-1:0] lin_phase_reg;
  reg  [  BIN_W-1:0] lin_tag_reg;
  reg  [ CELL_W-1:0] lin_second_reg;
  reg  [ CELL_W-1:0] behind_max_reg;
  reg  [ CELL_W-1:0] delay1_reg;
  reg  [ CELL_W-1:0] delay2_reg;
  reg                delay1_valid_reg;
  reg                delay2_valid_reg;

  // second peak for a final peak at 0 (phases 3 to K-3) or at 1 (4 to K-2)
  reg  [ CELL_W-1:0] zero_second_reg;
  reg  [ CELL_W-1:0] one_second_reg;

  reg                fold_reg;
  reg                done_reg;
  reg  [ CELL_W-1:0] peak_value_reg;
  reg  [PHASE_W-1:0] peak_phase_reg;
  reg  [  BIN_W-1:0] peak_bin_reg;
  reg  [ CELL_W-1:0] second_value_reg;

  wire               take = s_valid && (s_phase <= LAST);
  wire               take_zero = take && (s_phase == 0);
  wire               take_one = take && (s_phase == 1);
  wire               take_lin = take && (s_phase >= 2);
  wire [PHASE_W-1:0] phase = s_phase[PHASE_W-1:0];
  wire               new_peak = !lin_have_reg || (s_value > lin_peak_reg);
  wire               far = (phase - lin_phase_reg) > NEAR;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      zero_value_reg   <= {CELL_W{1'b0}};
      zero_tag_reg     <= {BIN_W{1'b0}};
      one_value_reg    <= {CELL_W{1'b0}};
      one_tag_reg      <= {BIN_W{1'b0}};
      lin_have_reg     <= 1'b0;
      lin_peak_reg     <= {CELL_W{1'b0}};
      lin_phase_reg    <= {PHASE_W{1'b0}};
      lin_tag_reg      <= {BIN_W{1'b0}};
      lin_second_reg   <= {CELL_W{1'b0}};
      behind_max_reg   <= {CELL_W{1'b0}};
      delay1_valid_reg <= 1'b0;
      delay2_valid_reg <= 1'b0;
      zero_second_reg  <= {CELL_W{1'b0}};
      one_second_reg   <= {CELL_W{1'b0}};
      fold_reg         <= 1'b0;
    end else begin
      fold_reg <= take && (s_phase == LAST);

      if (take_zero) begin
        zero_value_reg <= s_value;
        zero_tag_reg   <= s_tag;
      end
      if (take_one) begin
        one_value_reg <= s_value;
        one_tag_reg   <= s_tag;
      end

      if (take_lin) begin
        // a new peak inherits the maximum up to three phases behind it
        if (new_peak) begin
          lin_have_reg   <= 1'b1;
          lin_peak_reg   <= s_value;
          lin_phase_reg  <= phase;
          lin_tag_reg    <= s_tag;
          lin_second_reg <= behind_max_reg;
        end else if (far && (s_value > lin_second_reg)) begin
          lin_second_reg <= s_value;
        end

        if (delay2_valid_reg && (delay2_reg > behind_max_reg)) begin
          behind_max_reg <= delay2_reg;
        end
        delay1_valid_reg <= 1'b1;
        delay2_valid_reg <= delay1_valid_reg;
      end

      if (take && (s_phase >= 3) && (s_phase <= ZERO_FAR_LAST) && (s_value > zero_second_reg)) begin
        zero_second_reg <= s_value;
      end
      if (take && (s_phase >= 4) && (s_phase <= ONE_FAR_LAST) && (s_value > one_second_reg)) begin
        one_second_reg <= s_value;
      end
    end
  end

  always @(posedge clk) begin
    if (take_lin) begin
      delay1_reg <= s_value;
      delay2_reg <= delay1_reg;
    end
  end

  // fold phases 0 and 1 in, lower phase first on a tie
  wire zero_wins = (zero_value_reg >= one_value_reg) && (zero_value_reg >= lin_peak_reg);
  wire one_wins = !zero_wins && (one_value_reg >= lin_peak_reg);
  wire zero_far = (lin_phase_reg > 2) && ({1'b0, lin_phase_reg} < ONE_FAR_LAST);
  wire one_far = (lin_phase_reg > 3) && ({1'b0, lin_phase_reg} < LAST);
  wire [CELL_W-1:0] zero_part = zero_far ? zero_value_reg : {CELL_W{1'b0}};
  wire [CELL_W-1:0] one_part = one_far ? one_value_reg : {CELL_W{1'b0}};
  wire [CELL_W-1:0] ends_max = (zero_part > one_part) ? zero_part : one_part;
  wire [CELL_W-1:0] lin_second = (ends_max > lin_second_reg) ? ends_max : lin_second_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      done_reg         <= 1'b0;
      peak_value_reg   <= {CELL_W{1'b0}};
      peak_phase_reg   <= {PHASE_W{1'b0}};
      peak_bin_reg     <= {BIN_W{1'b0}};
      second_value_reg <= {CELL_W{1'b0}};
    end else begin
      done_reg <= fold_reg && !clear;
      if (fold_reg) begin
        if (zero_wins) begin
          peak_value_reg   <= zero_value_reg;
          peak_phase_reg   <= {PHASE_W{1'b0}};
          peak_bin_reg     <= zero_tag_reg;
          second_value_reg <= zero_second_reg;
        end else if (one_wins) begin
          peak_value_reg   <= one_value_reg;
          peak_phase_reg   <= {{(PHASE_W - 1) {1'b0}}, 1'b1};
          peak_bin_reg     <= one_tag_reg;
          second_value_reg <= one_second_reg;
        end else begin
          peak_value_reg   <= lin_peak_reg;
          peak_phase_reg   <= lin_phase_reg;
          peak_bin_reg     <= lin_tag_reg;
          second_value_reg <= lin_second;
        end
      end
    end
  end

  assign done         = done_reg;
  assign peak_value   = peak_value_reg;
  assign peak_phase   = peak_phase_reg;
  assign peak_bin     = peak_bin_reg;
  assign second_value = second_value_reg;

endmodule
