`include "mw_defs.vh"

module mw_track_channel_chk #(
    parameter NCO_W = 32,
    parameter CYC_W = 32,
    parameter CHIP_W = 10,
    parameter TICK_W = 48,
    parameter ACC_W = 18,
    parameter TXC_W = 32,
    parameter CODE_TICKS = 81840
) (
    input logic clk,
    input logic rst_n,

    input logic             smp_valid,
    input logic             enable,
    input logic [NCO_W-1:0] carr_aid,
    input logic [NCO_W-1:0] code_aid,
    input logic             code_carry,

    input logic              start_load,
    input logic [ NCO_W-1:0] start_carr,
    input logic [ NCO_W-1:0] start_code,
    input logic [CHIP_W-1:0] start_chip,
    input logic [ NCO_W-1:0] start_frac,
    input logic [TICK_W-1:0] start_tx_tick,

    input logic             upd_we,
    input logic [NCO_W-1:0] upd_carr,
    input logic [NCO_W-1:0] upd_code,
    input logic             txc_we,
    input logic [TXC_W-1:0] txc_ticks,

    input logic m_code_req,
    input logic m_code_gnt,

    input logic              dump_ack,
    input logic              dump_pending,
    input logic              overrun_evt,
    input logic [ ACC_W-1:0] dump_ie,
    input logic [ ACC_W-1:0] dump_qe,
    input logic [ ACC_W-1:0] dump_ip,
    input logic [ ACC_W-1:0] dump_qp,
    input logic [ ACC_W-1:0] dump_il,
    input logic [ ACC_W-1:0] dump_ql,
    input logic [TICK_W-1:0] dump_tx_tick,

    input logic              epoch_stb,
    input logic              meas_valid,
    input logic              lagged_reg,
    input logic              lag_mark,
    input logic [CHIP_W-1:0] meas_chip,
    input logic [ NCO_W-1:0] meas_frac,
    input logic [TICK_W-1:0] meas_tx_tick,
    input logic [ CYC_W-1:0] meas_carr_cyc,
    input logic [ NCO_W-1:0] meas_carr_phase,
    input logic              pend_valid_reg,
    input logic [ NCO_W-1:0] pend_carr_reg,
    input logic [ NCO_W-1:0] pend_code_reg,
    input logic              txc_valid_reg,
    input logic [ TXC_W-1:0] txc_reg,
    input logic              advance,
    input logic              stage2_reg,
    input logic              code_epoch,
    input logic              enter_word,
    input logic              word_last,
    input logic [ NCO_W-1:0] carr_phase_reg,
    input logic [      11:0] carr_base_reg,
    input logic [ CYC_W-1:0] carr_cyc_reg,
    input logic              carr_cyc_carry_reg,
    input logic [ NCO_W-1:0] code_frac_reg,
    input logic [CHIP_W-1:0] chip_reg,
    input logic [TICK_W-1:0] tx_tick_reg,
    input logic [ NCO_W-1:0] carr_word_reg,
    input logic [ NCO_W-1:0] code_word_reg,
    input logic              rd_busy_reg,
    input logic              rd_drop_reg,
    input logic [       1:0] rd_dest_reg
);

  localparam CHIPS = (1 << CHIP_W) - 1;
  localparam [1:0] DEST_NEXT = 2'd2;

  // shadow integrators in wide arithmetic, one step per processed sample
  logic                    shadow_valid;
  logic [ CYC_W+NCO_W-1:0] carr_integral;
  logic [CHIP_W+NCO_W-1:0] code_integral;
  logic [      TICK_W-1:0] tx_integral;
  logic [      TICK_W-1:0] tx_before;
  logic [       NCO_W-1:0] carr_word;
  logic [       NCO_W-1:0] code_word;
  logic                    pend_valid;
  logic [       NCO_W-1:0] pend_carr;
  logic [       NCO_W-1:0] pend_code;
  logic                    txc_valid;
  logic [       TXC_W-1:0] txc_value;
  logic                    wrap_reg;

  logic [  CHIP_W+NCO_W:0] code_period;
  logic [       NCO_W-1:0] carr_step;
  logic [       NCO_W-1:0] code_step;
  logic [  CHIP_W+NCO_W:0] code_total;
  logic                    code_wrap;
  logic [      TICK_W-1:0] txc_signed;
  // the top bit is zero after the wrap
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  CHIP_W+NCO_W:0] code_next;
  /* verilator lint_on UNUSEDSIGNAL */

  assign code_period = CHIPS << NCO_W;
  assign carr_step   = carr_word + carr_aid;
  assign code_step   = code_word + code_aid + {{(NCO_W - 1) {1'b0}}, code_carry};
  assign code_total  = {1'b0, code_integral} + {{(CHIP_W + 1) {1'b0}}, code_step};
  assign code_wrap   = advance && (code_total >= code_period);
  assign code_next   = code_wrap ? code_total - code_period : code_total;
  // a correction accepted up to the sample's own clock counts at its code epoch
  logic [TXC_W-1:0] txc_now;
  assign txc_now = txc_we ? txc_ticks : txc_value;
  assign txc_signed = (txc_we || txc_valid) ? {{(TICK_W - TXC_W) {txc_now[TXC_W-1]}}, txc_now} : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_valid <= 1'b0;
    end else if (start_load) begin
      shadow_valid <= 1'b1;
    end
    wrap_reg <= code_wrap && !start_load;
  end

  always_ff @(posedge clk) begin
    if (start_load) begin
      carr_integral <= '0;
      code_integral <= {start_chip, start_frac};
      tx_integral <= start_tx_tick;
      carr_word <= start_carr;
      code_word <= start_code;
    end else begin
      if (advance) begin
        carr_integral <= carr_integral + {{CYC_W{1'b0}}, carr_step};
        code_integral <= code_next[CHIP_W+NCO_W-1:0];
        tx_before <= tx_integral;
        if (code_wrap) begin
          tx_integral <= tx_integral + CODE_TICKS + txc_signed;
        end
      end
      if (wrap_reg && pend_valid) begin
        carr_word <= pend_carr;
        code_word <= pend_code;
      end
    end
  end

  // pending words and corrections count up to the epoch sample's own clock
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend_valid <= 1'b0;
      txc_valid  <= 1'b0;
    end else begin
      if (!enable || start_load) begin
        pend_valid <= 1'b0;
        txc_valid  <= 1'b0;
      end else begin
        if (upd_we) begin
          pend_valid <= 1'b1;
        end else if (wrap_reg) begin
          pend_valid <= 1'b0;
        end
        if (txc_we) begin
          txc_valid <= 1'b1;
        end else if (wrap_reg) begin
          txc_valid <= 1'b0;
        end
      end
    end
    if (upd_we) begin
      pend_carr <= upd_carr;
      pend_code <= upd_code;
    end
    if (txc_we) begin
      txc_value <= txc_ticks;
    end
  end

  // next code word arrival
  logic next_ready;
  always_ff @(posedge clk) begin
    if (!rst_n || start_load || enter_word) begin
      next_ready <= 1'b0;
    end else if (rd_busy_reg && !rd_drop_reg && rd_dest_reg == DEST_NEXT) begin
      next_ready <= 1'b1;
    end
  end

  logic [CYC_W-1:0] cycles_now;
  assign cycles_now = carr_cyc_reg + {{(CYC_W - 1) {1'b0}}, carr_cyc_carry_reg};

  // phase integrals, compared between samples
  a_carrier_integral :
  assert property (@(posedge clk) disable iff (!rst_n)
      shadow_valid && !stage2_reg |-> {cycles_now, carr_phase_reg} == carr_integral);
  a_code_integral :
  assert property (@(posedge clk) disable iff (!rst_n)
      shadow_valid && !stage2_reg |-> {chip_reg, code_frac_reg} == code_integral);
  a_tx_integral :
  assert property (@(posedge clk) disable iff (!rst_n)
      shadow_valid && !stage2_reg |-> tx_tick_reg == tx_integral);
  a_words_in_force :
  assert property (@(posedge clk) disable iff (!rst_n)
      shadow_valid && !stage2_reg |-> carr_word_reg == carr_word && code_word_reg == code_word);

  // carrier table index base, looked up a clock after the phase moves
  `include "mw_carr_offset.vh"

  logic [11:0] phase_units;
  logic [11:0] base_expected;
  always_comb begin
    phase_units = carr_phase_reg[NCO_W-1:NCO_W-12];
    if (phase_units[9]) begin
      base_expected = phase_units + {6'd0, carr_offset_magnitude(~phase_units[8:0])} - 12'd255;
    end else begin
      base_expected = phase_units - {6'd0, carr_offset_magnitude(phase_units[8:0])} - 12'd255;
    end
  end

  a_phase_settled :
  assert property (@(posedge clk) disable iff (!rst_n) advance |-> $stable(carr_phase_reg));
  a_index_base :
  assert property (@(posedge clk) disable iff (!rst_n) advance |-> carr_base_reg == base_expected);

  // samples reach the channel at least two clocks apart
  a_sample_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) smp_valid |=> !smp_valid);

  // pending words and correction
  a_pending_words :
  assert property (@(posedge clk) disable iff (!rst_n)
      shadow_valid |-> pend_valid_reg == pend_valid &&
      (!pend_valid || (pend_carr_reg == pend_carr && pend_code_reg == pend_code)));
  a_pending_correction :
  assert property (@(posedge clk) disable iff (!rst_n)
      shadow_valid |-> txc_valid_reg == txc_valid && (!txc_valid || txc_reg == txc_value));

  // epoch latch at the ports
  a_latch :
  assert property (@(posedge clk) disable iff (!rst_n)
      shadow_valid && epoch_stb && advance && !start_load && !lagged_reg && !lag_mark |=>
      meas_valid &&
      {meas_carr_cyc, meas_carr_phase} == $past(
      carr_integral
  ) && {meas_chip, meas_frac} == $past(
      code_integral
  ) && meas_tx_tick == $past(
      tx_integral
  ));

  // a lagged channel is never measured, from the sample that marks it
  a_latch_lagged :
  assert property (@(posedge clk) disable iff (!rst_n)
      epoch_stb && (lagged_reg || lag_mark) |=> !meas_valid);

  // one word load per code epoch
  a_words_only_at_epoch :
  assert property (@(posedge clk) disable iff (!rst_n) !code_epoch && !start_load |=> $stable(
      carr_word_reg
  ) && $stable(
      code_word_reg
  ));
  a_epoch_is_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) shadow_valid |-> code_epoch == wrap_reg);

  // generation advances: accepted starts and enable clears
  logic enable_prev;
  logic gen_step;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_prev <= 1'b0;
    end else begin
      enable_prev <= enable;
    end
  end
  assign gen_step = (start_load && enable) || (enable_prev && !enable);

  // dump handshake
  a_pending_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      dump_pending && !dump_ack && !gen_step |=> dump_pending);
  a_pending_set :
  assert property (@(posedge clk) disable iff (!rst_n) code_epoch && !gen_step |=> dump_pending);
  a_pending_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) dump_ack && !code_epoch |=> !dump_pending);
  a_pending_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) gen_step |=> !dump_pending);
  a_overrun_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) gen_step |=> !overrun_evt);
  a_overrun_cause :
  assert property (@(posedge clk) disable iff (!rst_n) overrun_evt |-> $past(
      code_epoch && dump_pending && !dump_ack
  ));
  a_dump_stable :
  assert property (@(posedge clk) disable iff (!rst_n) dump_pending && !code_epoch |=> $stable(
      dump_ie
  ) && $stable(
      dump_qe
  ) && $stable(
      dump_ip
  ) && $stable(
      dump_qp
  ) && $stable(
      dump_il
  ) && $stable(
      dump_ql
  ) && $stable(
      dump_tx_tick
  ));
  a_dump_tx :
  assert property (@(posedge clk) disable iff (!rst_n)
      shadow_valid && code_epoch && !start_load |=> dump_tx_tick == tx_before);

  // code prefetch never late
  a_next_word_ready :
  assert property (@(posedge clk) disable iff (!rst_n) advance && word_last |-> next_ready);
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_code_req && !m_code_gnt && enable && !start_load |=> m_code_req);

endmodule

bind mw_track_channel mw_track_channel_chk #(
    .NCO_W     (NCO_W),
    .CYC_W     (CYC_W),
    .CHIP_W    (CHIP_W),
    .TICK_W    (TICK_W),
    .ACC_W     (ACC_W),
    .TXC_W     (TXC_W),
    .CODE_TICKS(CODE_TICKS)
) u_mw_track_channel_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .smp_valid         (smp_valid),
    .enable            (enable),
    .carr_aid          (carr_aid),
    .code_aid          (code_aid),
    .code_carry        (code_carry),
    .start_load        (start_load),
    .start_carr        (start_carr),
    .start_code        (start_code),
    .start_chip        (start_chip),
    .start_frac        (start_frac),
    .start_tx_tick     (start_tx_tick),
    .upd_we            (upd_we),
    .upd_carr          (upd_carr),
    .upd_code          (upd_code),
    .txc_we            (txc_we),
    .txc_ticks         (txc_ticks),
    .m_code_req        (m_code_req),
    .m_code_gnt        (m_code_gnt),
    .dump_ack          (dump_ack),
    .dump_pending      (dump_pending),
    .overrun_evt       (overrun_evt),
    .dump_ie           (dump_ie),
    .dump_qe           (dump_qe),
    .dump_ip           (dump_ip),
    .dump_qp           (dump_qp),
    .dump_il           (dump_il),
    .dump_ql           (dump_ql),
    .dump_tx_tick      (dump_tx_tick),
    .epoch_stb         (epoch_stb),
    .meas_valid        (meas_valid),
    .lagged_reg        (lagged_reg),
    .lag_mark          (lag_mark),
    .meas_chip         (meas_chip),
    .meas_frac         (meas_frac),
    .meas_tx_tick      (meas_tx_tick),
    .meas_carr_cyc     (meas_carr_cyc),
    .meas_carr_phase   (meas_carr_phase),
    .pend_valid_reg    (pend_valid_reg),
    .pend_carr_reg     (pend_carr_reg),
    .pend_code_reg     (pend_code_reg),
    .txc_valid_reg     (txc_valid_reg),
    .txc_reg           (txc_reg),
    .advance           (advance),
    .stage2_reg        (stage2_reg),
    .code_epoch        (code_epoch),
    .enter_word        (enter_word),
    .word_last         (word_last),
    .carr_phase_reg    (carr_phase_reg),
    .carr_base_reg     (carr_base_reg),
    .carr_cyc_reg      (carr_cyc_reg),
    .carr_cyc_carry_reg(carr_cyc_carry_reg),
    .code_frac_reg     (code_frac_reg),
    .chip_reg          (chip_reg),
    .tx_tick_reg       (tx_tick_reg),
    .carr_word_reg     (carr_word_reg),
    .code_word_reg     (code_word_reg),
    .rd_busy_reg       (rd_busy_reg),
    .rd_drop_reg       (rd_drop_reg),
    .rd_dest_reg       (rd_dest_reg)
);
