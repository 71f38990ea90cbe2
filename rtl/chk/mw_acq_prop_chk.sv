`include "mw_defs.vh"

module mw_acq_prop_chk (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       start,
    input logic [`MW_ACQ_PHASE_W-1:0] k,
    input logic [`MW_ACQ_COUNT_W-1:0] m,
    input logic [      `MW_NCO_W-1:0] dopp,
    input logic [      `MW_NCO_W-1:0] if_word,
    input logic [      `MW_NCO_W-1:0] carr_aid,
    input logic [      `MW_NCO_W-1:0] code_aid,
    input logic [     `MW_TICK_W-1:0] start_tick,
    input logic                       done,
    input logic [     `MW_CHIP_W-1:0] chip,
    input logic [               31:0] frac,
    input logic [`MW_ACQ_PHASE_W-1:0] half,
    input logic [      `MW_NCO_W-1:0] code_dopp,
    input logic [      `MW_NCO_W-1:0] carr_word,
    input logic [      `MW_NCO_W-1:0] code_word,
    input logic [     `MW_TICK_W-1:0] tx_tick
);

  localparam logic [7:0] MaxLatency = 8'd40;
  localparam longint CodeRecip = {32'd0, `MW_ACQ_CODE_RECIP};
  localparam longint Chips = `MW_CHIPS_PER_CODE;

  // expected record, straight from the formulas with 64-bit arithmetic
  logic [31:0] cd;
  logic [31:0] word;
  logic [63:0] ph;
  logic [32:0] round_top;
  logic [63:0] chip_full;
  logic [ 9:0] round_chip;
  logic [47:0] tx_full;

  always_comb begin
    cd = 32'((longint'($signed(dopp)) * CodeRecip + 64'sd2147483648) >>> 32);
    word = `MW_ACQ_CODE_NOMINAL + cd;
    ph = ({53'd0, k} << 31) + {32'd0, m} * {32'd0, word};
    round_top = 33'((ph + 64'h4000_0000) >> 31);
    chip_full = {32'd0, ph[63:32]} % Chips;
    round_chip = 10'({32'd0, round_top[32:1]} % Chips);
    tx_full = start_tick - 48'(chip_full * `MW_TICKS_PER_CHIP);
  end

  logic        open_reg;
  logic [ 7:0] age_reg;
  logic [ 9:0] exp_chip_reg;
  logic [31:0] exp_frac_reg;
  logic [10:0] exp_half_reg;
  logic [31:0] exp_cd_reg;
  logic [31:0] exp_carr_reg;
  logic [31:0] exp_code_reg;
  logic [47:0] exp_tx_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_reg <= 1'b0;
      age_reg  <= '0;
    end else if (start) begin
      open_reg     <= 1'b1;
      age_reg      <= '0;
      exp_chip_reg <= chip_full[9:0];
      exp_frac_reg <= ph[31:0];
      exp_half_reg <= {round_chip, round_top[0]};
      exp_cd_reg   <= cd;
      exp_carr_reg <= if_word + dopp - carr_aid;
      exp_code_reg <= word - code_aid;
      exp_tx_reg   <= tx_full;
    end else if (done) begin
      open_reg <= 1'b0;
    end else if (open_reg) begin
      age_reg <= age_reg + 8'd1;
    end
  end

  // one done per start, within the bound
  a_prop_done_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done);
  a_prop_done_opened :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> open_reg);
  a_prop_latency :
  assert property (@(posedge clk) disable iff (!rst_n) open_reg |-> age_reg <= MaxLatency);

  // record
  a_prop_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      done |-> chip == exp_chip_reg && frac == exp_frac_reg && half == exp_half_reg);
  a_prop_words :
  assert property (@(posedge clk) disable iff (!rst_n)
      done |-> code_dopp == exp_cd_reg && carr_word == exp_carr_reg && code_word == exp_code_reg);
  a_prop_tx :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> tx_tick == exp_tx_reg);
  a_prop_ranges :
  assert property (@(posedge clk) disable iff (!rst_n)
      done |-> chip < `MW_CHIPS_PER_CODE && half < `MW_ACQ_PHASES);

  // results hold until the next start
  a_prop_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !open_reg && !start |=> $stable(
      chip
  ) && $stable(
      frac
  ) && $stable(
      half
  ) && $stable(
      code_dopp
  ) && $stable(
      carr_word
  ) && $stable(
      code_word
  ) && $stable(
      tx_tick
  ));

  // cover points
  c_search_first_phase :
  cover property (@(posedge clk) disable iff (!rst_n) start && k == '0);
  c_search_last_phase :
  cover property (@(posedge clk) disable iff (!rst_n) start && k == `MW_ACQ_PHASES - 1);
  c_handover_last_chip :
  cover property (@(posedge clk) disable iff (!rst_n) done && chip == `MW_CHIPS_PER_CODE - 1);

endmodule

bind mw_acq_prop mw_acq_prop_chk u_mw_acq_prop_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .start     (start),
    .k         (k),
    .m         (m),
    .dopp      (dopp),
    .if_word   (if_word),
    .carr_aid  (carr_aid),
    .code_aid  (code_aid),
    .start_tick(start_tick),
    .done      (done),
    .chip      (chip),
    .frac      (frac),
    .half      (half),
    .code_dopp (code_dopp),
    .carr_word (carr_word),
    .code_word (code_word),
    .tx_tick   (tx_tick)
);
