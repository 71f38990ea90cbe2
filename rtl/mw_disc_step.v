`include "mw_defs.vh"

module mw_disc_step (
    input wire clk,
    input wire rst_n,

    input wire                  tstep_stb,
    input wire [`MW_STEP_W-1:0] tstep_ticks,

    input wire early,
    input wire book,
    input wire valid,

    input wire [`MW_STEP_W-1:0] blast_hi,
    input wire [`MW_STEP_W-1:0] bavg_hi,
    input wire [`MW_STEP_W-1:0] bin_hi,

    output wire                  step_pending,
    output wire [`MW_STEP_W-1:0] blast_step,
    output wire [`MW_STEP_W-1:0] bavg_step,
    output wire [`MW_STEP_W-1:0] bin_step,
    output wire                  book_ready,
    output wire [`MW_STEP_W-1:0] blast_book,
    output wire [`MW_STEP_W-1:0] bavg_book
);

  reg                  step_d1_reg;
  reg [`MW_STEP_W-1:0] step_d1_ticks_reg;
  reg [`MW_STEP_W-1:0] step_acc_reg;
  reg [`MW_STEP_W-1:0] blast_book_reg;
  reg [`MW_STEP_W-1:0] bavg_book_reg;
  reg                  book_ok_reg;

  // a registered step moves the kept biases directly
  assign blast_step = blast_hi + step_d1_ticks_reg;
  assign bavg_step  = bavg_hi + step_d1_ticks_reg;
  assign bin_step   = bin_hi + step_d1_ticks_reg;

  // steps during a processing are summed
  wire [`MW_STEP_W-1:0] acc_step = step_acc_reg + step_d1_ticks_reg;

  // booked biases formed a clock ahead from the sum
  wire [`MW_STEP_W-1:0] blast_acc = (valid ? bin_hi : blast_hi) + step_acc_reg;
  wire [`MW_STEP_W-1:0] bavg_acc = bavg_hi + step_acc_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      step_d1_reg       <= 1'b0;
      step_d1_ticks_reg <= {`MW_STEP_W{1'b0}};
      step_acc_reg      <= {`MW_STEP_W{1'b0}};
      blast_book_reg    <= {`MW_STEP_W{1'b0}};
      bavg_book_reg     <= {`MW_STEP_W{1'b0}};
      book_ok_reg       <= 1'b0;
    end else begin
      step_d1_reg       <= tstep_stb;
      step_d1_ticks_reg <= tstep_ticks;
      if (early) begin
        step_acc_reg <= {`MW_STEP_W{1'b0}};
      end else if (step_d1_reg) begin
        step_acc_reg <= acc_step;
      end

      // the booked values are good once the sum has held for a clock of the booking step
      blast_book_reg <= blast_acc;
      bavg_book_reg  <= bavg_acc;
      book_ok_reg    <= book && !step_d1_reg;
    end
  end

  assign step_pending = step_d1_reg;
  assign book_ready   = book && book_ok_reg && !tstep_stb && !step_d1_reg;
  assign blast_book   = blast_book_reg;
  assign bavg_book    = bavg_book_reg;

endmodule
