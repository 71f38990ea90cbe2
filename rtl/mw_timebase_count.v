`include "mw_defs.vh"

module mw_timebase_count (
    input wire clk,
    input wire rst_n,

    input wire       s_sample_valid,
    input wire [1:0] s_sample_data,
    input wire       run_req,

    input wire                  step_now,
    input wire [`MW_STEP_W-1:0] shd_step,

    output wire                  smp_valid,
    output wire [           1:0] smp_data,
    output wire                  cadence_evt,
    output wire [`MW_TICK_W-1:0] tick
);

  // sample framing and cadence
  reg       smp_valid_reg;
  reg [1:0] smp_data_reg;
  reg [2:0] gap_reg;
  reg       first_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      smp_valid_reg <= 1'b0;
      smp_data_reg  <= 2'b00;
      gap_reg       <= 3'd0;
      first_reg     <= 1'b1;
    end else begin
      smp_valid_reg <= s_sample_valid;
      smp_data_reg  <= s_sample_data;
      if (smp_valid_reg) begin
        gap_reg <= 3'd1;
      end else if (gap_reg != 3'd7) begin
        gap_reg <= gap_reg + 3'd1;
      end
      if (smp_valid_reg) begin
        first_reg <= 1'b0;
      end else if (run_req) begin
        first_reg <= 1'b1;
      end
    end
  end

  assign smp_valid = smp_valid_reg;
  assign smp_data = smp_data_reg;
  assign cadence_evt = smp_valid_reg && !first_reg && !run_req && (gap_reg != 3'd5);

  // tick counter, moved by D on top of the increment at a step
  reg [`MW_TICK_W-1:0] tick_reg;
  wire [`MW_TICK_W-1:0] step_ext = {{(`MW_TICK_W - `MW_STEP_W) {shd_step[`MW_STEP_W-1]}}, shd_step};

  always @(posedge clk) begin
    if (!rst_n) begin
      tick_reg <= {`MW_TICK_W{1'b0}};
    end else begin
      tick_reg <= tick_reg + {{(`MW_TICK_W - 1) {1'b0}}, 1'b1} +
          (step_now ? step_ext : {`MW_TICK_W{1'b0}});
    end
  end

  assign tick = tick_reg;

endmodule
