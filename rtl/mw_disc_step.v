`include "mw_defs.vh"

module mw_disc_step (
    input wire clk,
    input wire rst_n,

    input wire                  tstep_stb,
    input wire [`MW_STEP_W-1:0] tstep_ticks,

    input wire early,
    input wire decide,
    input wire book,
    input wire valid,

    input wire                  load,
    input wire [`MW_BIAS_W-1:0] sol_bias,
    input wire                  bavg_write,
    input wire [`MW_BIAS_W-1:0] bavg_value,

    output wire [`MW_BIAS_W-1:0] bias,
    output wire [`MW_BIAS_W-1:0] blast,
    output wire [`MW_BIAS_W-1:0] bavg,
    output wire                  book_ready,

    output wire [`MW_BIAS_W-1:0] bias_shown,
    output wire [`MW_BIAS_W-1:0] bavg_shown
);

  reg  [`MW_BIAS_W-1:0] bin_reg;
  reg  [`MW_BIAS_W-1:0] blast_reg;
  reg  [`MW_BIAS_W-1:0] bavg_reg;
  reg                   step_d1_reg;
  reg  [`MW_STEP_W-1:0] step_d1_ticks_reg;
  reg  [`MW_STEP_W-1:0] step_acc_reg;
  reg  [`MW_STEP_W-1:0] blast_book_reg;
  reg  [`MW_STEP_W-1:0] bavg_book_reg;
  reg                   book_ok_reg;
  reg  [`MW_STEP_W-1:0] bias_shown_reg;
  reg  [`MW_BIAS_W-1:0] bavg_shown_reg;

  // a registered step moves the kept biases directly
  wire [`MW_STEP_W-1:0] blast_step = blast_reg[63:32] + step_d1_ticks_reg;
  wire [`MW_STEP_W-1:0] bavg_step = bavg_reg[63:32] + step_d1_ticks_reg;
  wire [`MW_STEP_W-1:0] bin_step = bin_reg[63:32] + step_d1_ticks_reg;

  // steps during a processing are summed
  wire [`MW_STEP_W-1:0] acc_step = step_acc_reg + step_d1_ticks_reg;

  // booked biases formed a clock ahead from the sum
  wire [`MW_STEP_W-1:0] blast_acc = (valid ? bin_reg[63:32] : blast_reg[63:32]) + step_acc_reg;
  wire [`MW_STEP_W-1:0] bavg_acc = bavg_reg[63:32] + step_acc_reg;

  // the ports take a step in the clock after it, ahead of the kept values
  wire [`MW_STEP_W-1:0] step_now = tstep_stb ? tstep_ticks : {`MW_STEP_W{1'b0}};
  wire [`MW_STEP_W-1:0] bias_shown_step = bias_shown_reg + step_now;
  wire [`MW_STEP_W-1:0] bavg_shown_step = bavg_shown_reg[63:32] + step_now;

  always @(posedge clk) begin
    if (!rst_n) begin
      bin_reg           <= {`MW_BIAS_W{1'b0}};
      blast_reg         <= {`MW_BIAS_W{1'b0}};
      bavg_reg          <= {`MW_BIAS_W{1'b0}};
      step_d1_reg       <= 1'b0;
      step_d1_ticks_reg <= {`MW_STEP_W{1'b0}};
      step_acc_reg      <= {`MW_STEP_W{1'b0}};
      blast_book_reg    <= {`MW_STEP_W{1'b0}};
      bavg_book_reg     <= {`MW_STEP_W{1'b0}};
      book_ok_reg       <= 1'b0;
      bias_shown_reg    <= {`MW_STEP_W{1'b0}};
      bavg_shown_reg    <= {`MW_BIAS_W{1'b0}};
    end else begin
      step_d1_reg       <= tstep_stb;
      step_d1_ticks_reg <= tstep_ticks;
      if (early) begin
        step_acc_reg <= {`MW_STEP_W{1'b0}};
      end else if (step_d1_reg) begin
        step_acc_reg <= acc_step;
      end

      // steps up to the decision step move the kept biases at once
      if (early && step_d1_reg) begin
        blast_reg[63:32] <= blast_step;
        bavg_reg[63:32]  <= bavg_step;
      end
      if (load) begin
        bin_reg <= sol_bias;
      end
      if (decide && step_d1_reg) begin
        bin_reg[63:32] <= bin_step;
      end
      if (bavg_write) begin
        bavg_reg <= bavg_value;
      end

      // the booked values are good once the sum has held for a clock of the booking step
      blast_book_reg <= blast_acc;
      bavg_book_reg  <= bavg_acc;
      book_ok_reg    <= book && !step_d1_reg;
      if (book_ready) begin
        if (valid) begin
          blast_reg[31:0] <= bin_reg[31:0];
        end
        blast_reg[63:32] <= blast_book_reg;
        bavg_reg[63:32]  <= bavg_book_reg;
      end

      // shown values change only at the booking and at steps
      if (book_ready) begin
        bias_shown_reg <= blast_book_reg;
        bavg_shown_reg <= {bavg_book_reg, bavg_reg[31:0]};
      end else begin
        bias_shown_reg        <= bias_shown_step;
        bavg_shown_reg[63:32] <= bavg_shown_step;
      end
    end
  end

  assign book_ready = book && book_ok_reg && !tstep_stb && !step_d1_reg;
  assign bias       = bin_reg;
  assign blast      = blast_reg;
  assign bavg       = bavg_reg;
  assign bias_shown = {bias_shown_reg, blast_reg[31:0]};
  assign bavg_shown = bavg_shown_reg;

endmodule
