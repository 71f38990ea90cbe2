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

  reg                   step_d1_reg;
  reg  [`MW_STEP_W-1:0] step_d1_ticks_reg;
  reg  [`MW_STEP_W-1:0] step_acc_reg;
  reg  [`MW_STEP_W-1:0] blast_book_reg;
  reg  [`MW_STEP_W-1:0] bavg_book_reg;
  reg                   book_ok_reg;

  // the carries out of these sums fall outside the words
  /* verilator lint_off UNUSEDSIGNAL */
  wire [           5:0] carry;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`MW_STEP_W-1:0] acc_step;
  wire [`MW_STEP_W-1:0] blast_acc;
  wire [`MW_STEP_W-1:0] bavg_acc;

  // a registered step moves the kept biases directly
  mw_sol_add #(
      .WIDTH(`MW_STEP_W)
  ) u_blast_step (
      .a   (blast_hi),
      .b   (step_d1_ticks_reg),
      .cin (1'b0),
      .sum (blast_step),
      .cout(carry[0])
  );

  mw_sol_add #(
      .WIDTH(`MW_STEP_W)
  ) u_bavg_step (
      .a   (bavg_hi),
      .b   (step_d1_ticks_reg),
      .cin (1'b0),
      .sum (bavg_step),
      .cout(carry[1])
  );

  mw_sol_add #(
      .WIDTH(`MW_STEP_W)
  ) u_bin_step (
      .a   (bin_hi),
      .b   (step_d1_ticks_reg),
      .cin (1'b0),
      .sum (bin_step),
      .cout(carry[2])
  );

  // steps during a processing are summed
  mw_sol_add #(
      .WIDTH(`MW_STEP_W)
  ) u_acc_step (
      .a   (step_acc_reg),
      .b   (step_d1_ticks_reg),
      .cin (1'b0),
      .sum (acc_step),
      .cout(carry[3])
  );

  // booked biases formed a clock ahead from the sum
  mw_sol_add #(
      .WIDTH(`MW_STEP_W)
  ) u_blast_acc (
      .a   (valid ? bin_hi : blast_hi),
      .b   (step_acc_reg),
      .cin (1'b0),
      .sum (blast_acc),
      .cout(carry[4])
  );

  mw_sol_add #(
      .WIDTH(`MW_STEP_W)
  ) u_bavg_acc (
      .a   (bavg_hi),
      .b   (step_acc_reg),
      .cin (1'b0),
      .sum (bavg_acc),
      .cout(carry[5])
  );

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
