`include "mw_defs.vh"

module mw_acq_capture_chk #(
    parameter int MS = `MW_ACQ_MS
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       smp_valid,
    input logic [                1:0] smp_data,
    input logic [     `MW_TICK_W-1:0] tick,
    input logic                       aid_valid,
    input logic [      `MW_NCO_W-1:0] carr_aid,
    input logic [      `MW_NCO_W-1:0] code_aid,
    input logic                       cap_req,
    input logic                       abort,
    input logic                       fe_valid,
    input logic                       fe_first,
    input logic [                1:0] fe_data,
    input logic                       ram_we,
    input logic [`MW_ACQ_CAPT_AW-1:0] ram_addr,
    input logic                       cap_busy,
    input logic                       cap_done,
    input logic [     `MW_TICK_W-1:0] cap_tick,
    input logic [      `MW_NCO_W-1:0] cap_carr_aid,
    input logic [      `MW_NCO_W-1:0] cap_code_aid,
    input logic [`MW_ACQ_COUNT_W-1:0] smp_count,
    input logic [`MW_ACQ_COUNT_W-1:0] cap_start_count,
    input logic                       off_cadence
);

  localparam int Samples = `MW_ACQ_MS_SAMPLES * MS;
  localparam int Inputs = Samples * `MW_ACQ_DECIM;
  localparam int Words = (Samples + 7) / 8;

  logic                       armed_reg;
  logic [               31:0] fed_reg;
  logic [               31:0] written_reg;
  logic [`MW_ACQ_COUNT_W-1:0] next_count_reg;
  logic [      `MW_NCO_W-1:0] carr_aid_reg;
  logic [      `MW_NCO_W-1:0] code_aid_reg;
  logic                       sampled_reg;
  logic [                4:0] since_reg;

  // request, samples fed and words written since the first sample
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed_reg      <= 1'b0;
      fed_reg        <= '0;
      written_reg    <= '0;
      next_count_reg <= '0;
      carr_aid_reg   <= '0;
      code_aid_reg   <= '0;
    end else begin
      if (abort || fe_first) begin
        armed_reg <= 1'b0;
      end else if (cap_req && !cap_busy) begin
        armed_reg <= 1'b1;
      end
      if (fe_first) begin
        fed_reg     <= 32'd1;
        written_reg <= '0;
      end else if (fe_valid) begin
        fed_reg <= fed_reg + 32'd1;
      end
      if (ram_we && !fe_first) begin
        written_reg <= written_reg + 32'd1;
      end
      if (smp_valid) begin
        next_count_reg <= smp_count + 1'b1;
      end
      if (aid_valid) begin
        carr_aid_reg <= carr_aid;
        code_aid_reg <= code_aid;
      end
    end
  end

  // clocks since the last sample
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sampled_reg <= 1'b0;
      since_reg   <= '0;
    end else if (smp_valid) begin
      sampled_reg <= 1'b1;
      since_reg   <= 5'd1;
    end else if (since_reg != 5'd31) begin
      since_reg <= since_reg + 5'd1;
    end
  end

  // requests while a capture runs are not expected
  a_cap_req_idle :
  assert property (@(posedge clk) disable iff (!rst_n) cap_req |-> !cap_busy);
  a_cap_req_busy :
  assert property (@(posedge clk) disable iff (!rst_n) cap_req && !abort |=> cap_busy);

  // front-end gating
  a_cap_fe_sample :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_valid |-> smp_valid && cap_busy && !abort && fe_data == smp_data);
  a_cap_fe_first :
  assert property (@(posedge clk) disable iff (!rst_n) fe_first |-> fe_valid && armed_reg);
  a_cap_fe_armed :
  assert property (@(posedge clk) disable iff (!rst_n) armed_reg && smp_valid && !abort |-> fe_first);
  a_cap_fe_count :
  assert property (@(posedge clk) disable iff (!rst_n) fe_valid && !fe_first |-> fed_reg < Inputs);

  // capture words in address order, every word exactly once
  a_cap_word_addr :
  assert property (@(posedge clk) disable iff (!rst_n) ram_we |-> ram_addr == written_reg[`MW_ACQ_CAPT_AW-1:0]);
  a_cap_word_count :
  assert property (@(posedge clk) disable iff (!rst_n) ram_we |-> written_reg < Words);
  a_cap_done_words :
  assert property (@(posedge clk) disable iff (!rst_n)
      cap_done |-> written_reg == Words && fed_reg == Inputs && !cap_busy);
  a_cap_done_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) cap_done |-> $past(ram_we && cap_busy));
  a_cap_done_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) cap_done |=> !cap_done);

  // abort
  a_cap_abort_idle :
  assert property (@(posedge clk) disable iff (!rst_n) abort |=> !cap_busy && !ram_we && !cap_done);

  // sample counter and the first-sample latches
  a_cap_count_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      smp_valid |-> smp_count == (fe_first ? '0 : next_count_reg));
  a_cap_start_count :
  assert property (@(posedge clk) disable iff (!rst_n) fe_first |=> cap_start_count == $past(
      next_count_reg
  ));
  a_cap_first_tick :
  assert property (@(posedge clk) disable iff (!rst_n) fe_first |=> cap_tick == $past(tick));
  a_cap_first_aid :
  assert property (@(posedge clk) disable iff (!rst_n) fe_first |=> cap_carr_aid == $past(
      carr_aid_reg
  ) && cap_code_aid == $past(
      code_aid_reg
  ));

  // cadence of every sample with one before it since reset
  a_cap_off_cadence :
  assert property (@(posedge clk) disable iff (!rst_n)
      off_cadence == (smp_valid && (!sampled_reg || since_reg != `MW_CLKS_PER_SAMPLE)));
  a_cap_off_cadence_sample :
  assert property (@(posedge clk) disable iff (!rst_n) off_cadence |-> smp_valid);

  a_cap_latch_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !fe_first |=> $stable(
      cap_tick
  ) && $stable(
      cap_carr_aid
  ) && $stable(
      cap_code_aid
  ) && $stable(
      cap_start_count
  ));

endmodule

bind mw_acq_capture mw_acq_capture_chk #(
    .MS(MS)
) u_mw_acq_capture_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .smp_valid      (smp_valid),
    .smp_data       (smp_data),
    .tick           (tick),
    .aid_valid      (aid_valid),
    .carr_aid       (carr_aid),
    .code_aid       (code_aid),
    .cap_req        (cap_req),
    .abort          (abort),
    .fe_valid       (fe_valid),
    .fe_first       (fe_first),
    .fe_data        (fe_data),
    .ram_we         (ram_we),
    .ram_addr       (ram_addr),
    .cap_busy       (cap_busy),
    .cap_done       (cap_done),
    .cap_tick       (cap_tick),
    .cap_carr_aid   (cap_carr_aid),
    .cap_code_aid   (cap_code_aid),
    .smp_count      (smp_count),
    .cap_start_count(cap_start_count),
    .off_cadence    (off_cadence)
);
