`include "mw_defs.vh"

module mw_disc_shadow (
    input wire clk,
    input wire rst_n,

    input wire                   edge_stb,
    input wire [`MW_STEER_W-1:0] shd_steer,
    input wire [ `MW_GAIN_W-1:0] shd_kp,
    input wire [ `MW_GAIN_W-1:0] shd_ki,
    input wire [`MW_SHIFT_W-1:0] shd_avg_shift,
    input wire [`MW_SHIFT_W-1:0] shd_rate_shift,
    input wire [`MW_SHIFT_W-1:0] shd_drift_shift,
    input wire [ `MW_BIAS_W-1:0] shd_preset,
    input wire                   shd_preset_arm,

    input wire apply,
    input wire preset_take,

    output wire [`MW_STEER_W-1:0] steer,
    output wire [ `MW_GAIN_W-1:0] kp,
    output wire [ `MW_GAIN_W-1:0] ki,
    output wire [`MW_SHIFT_W-1:0] avg_shift,
    output wire [`MW_SHIFT_W-1:0] rate_shift,
    output wire [`MW_SHIFT_W-1:0] drift_shift,
    output wire                   preset_arm,
    output wire [ `MW_BIAS_W-1:0] preset
);

  // active copies
  reg  [`MW_STEER_W-1:0] steer_reg;
  reg  [ `MW_GAIN_W-1:0] kp_reg;
  reg  [ `MW_GAIN_W-1:0] ki_reg;
  reg  [`MW_SHIFT_W-1:0] avg_shift_reg;
  reg  [`MW_SHIFT_W-1:0] rate_shift_reg;
  reg  [`MW_SHIFT_W-1:0] drift_shift_reg;
  reg                    preset_arm_reg;
  reg  [ `MW_BIAS_W-1:0] preset_reg;

  // waiting copies
  reg                    wait_valid_reg;
  reg  [`MW_STEER_W-1:0] wait_steer_reg;
  reg  [ `MW_GAIN_W-1:0] wait_kp_reg;
  reg  [ `MW_GAIN_W-1:0] wait_ki_reg;
  reg  [`MW_SHIFT_W-1:0] wait_avg_shift_reg;
  reg  [`MW_SHIFT_W-1:0] wait_rate_shift_reg;
  reg  [`MW_SHIFT_W-1:0] wait_drift_shift_reg;
  reg                    wait_preset_arm_reg;
  reg  [ `MW_BIAS_W-1:0] wait_preset_reg;

  wire                   edge_preset = edge_stb && shd_preset_arm;

  always @(posedge clk) begin
    if (!rst_n) begin
      steer_reg            <= `MW_STEER_NORMAL;
      kp_reg               <= {`MW_GAIN_W{1'b0}};
      ki_reg               <= {`MW_GAIN_W{1'b0}};
      avg_shift_reg        <= {`MW_SHIFT_W{1'b0}};
      rate_shift_reg       <= {`MW_SHIFT_W{1'b0}};
      drift_shift_reg      <= {`MW_SHIFT_W{1'b0}};
      preset_arm_reg       <= 1'b0;
      preset_reg           <= {`MW_BIAS_W{1'b0}};
      wait_valid_reg       <= 1'b0;
      wait_steer_reg       <= `MW_STEER_NORMAL;
      wait_kp_reg          <= {`MW_GAIN_W{1'b0}};
      wait_ki_reg          <= {`MW_GAIN_W{1'b0}};
      wait_avg_shift_reg   <= {`MW_SHIFT_W{1'b0}};
      wait_rate_shift_reg  <= {`MW_SHIFT_W{1'b0}};
      wait_drift_shift_reg <= {`MW_SHIFT_W{1'b0}};
      wait_preset_arm_reg  <= 1'b0;
      wait_preset_reg      <= {`MW_BIAS_W{1'b0}};
    end else begin
      // copies at the edge
      if (edge_stb) begin
        wait_valid_reg       <= 1'b1;
        wait_steer_reg       <= shd_steer;
        wait_kp_reg          <= shd_kp;
        wait_ki_reg          <= shd_ki;
        wait_avg_shift_reg   <= shd_avg_shift;
        wait_rate_shift_reg  <= shd_rate_shift;
        wait_drift_shift_reg <= shd_drift_shift;
      end
      if (edge_preset) begin
        wait_preset_arm_reg <= 1'b1;
        wait_preset_reg     <= shd_preset;
      end

      // the waiting set becomes active at the start of a processing
      if (apply) begin
        if (wait_valid_reg && !edge_stb) begin
          wait_valid_reg <= 1'b0;
        end
        if (wait_valid_reg) begin
          steer_reg       <= wait_steer_reg;
          kp_reg          <= wait_kp_reg;
          ki_reg          <= wait_ki_reg;
          avg_shift_reg   <= wait_avg_shift_reg;
          rate_shift_reg  <= wait_rate_shift_reg;
          drift_shift_reg <= wait_drift_shift_reg;
        end
        if (wait_preset_arm_reg) begin
          preset_arm_reg <= 1'b1;
          preset_reg     <= wait_preset_reg;
          if (!edge_preset) begin
            wait_preset_arm_reg <= 1'b0;
          end
        end
      end

      if (preset_take) begin
        preset_arm_reg <= 1'b0;
      end
    end
  end

  assign steer       = steer_reg;
  assign kp          = kp_reg;
  assign ki          = ki_reg;
  assign avg_shift   = avg_shift_reg;
  assign rate_shift  = rate_shift_reg;
  assign drift_shift = drift_shift_reg;
  assign preset_arm  = preset_arm_reg;
  assign preset      = preset_reg;

endmodule
