`include "mw_defs.vh"

module mw_loop_engine_chk #(
    parameter int NCH = `MW_NCH
) (
    input logic clk,
    input logic rst_n,

    input logic [          NCH-1:0] dump_pending,
    input logic [     `MW_CH_W-1:0] m_dump_sel,
    input logic                     m_dump_ack,
    input logic [    `MW_GEN_W-1:0] m_dump_gen,
    input logic [NCH*`MW_GEN_W-1:0] ch_gen,

    input logic                 m_upd_valid,
    input logic [ `MW_CH_W-1:0] m_upd_ch,
    input logic [`MW_GEN_W-1:0] m_upd_gen,

    input logic        m_rec_valid,
    input logic        m_rec_first,
    input logic [31:0] m_rec_data,

    input logic [          NCH-1:0] ch_lock,
    input logic [          NCH-1:0] ch_fll,
    input logic [          NCH-1:0] ch_bitsync,
    input logic [NCH*`MW_CN0_W-1:0] ch_cn0,
    input logic [          NCH-1:0] lock_lost_evt,
    input logic                     commit,
    input logic [          NCH-1:0] channel_onehot,
    input logic                     ram_rd_en
);

  localparam int GenW = `MW_GEN_W;
  localparam int Cn0W = `MW_CN0_W;
  localparam int Budget = 400;

  logic                 open_reg;
  logic                 stale_reg;
  logic [ `MW_CH_W-1:0] open_ch_reg;
  logic [`MW_GEN_W-1:0] open_gen_reg;
  logic [          9:0] age_reg;
  logic [          3:0] rec_count_reg;
  logic [          3:0] rec_length_reg;
  logic [`MW_GEN_W-1:0] sel_gen;
  logic [`MW_GEN_W-1:0] open_ch_gen;
  logic [`MW_GEN_W-1:0] upd_ch_gen;

  assign sel_gen     = ch_gen[m_dump_sel*GenW+:GenW];
  assign open_ch_gen = ch_gen[open_ch_reg*GenW+:GenW];
  assign upd_ch_gen  = ch_gen[m_upd_ch*GenW+:GenW];

  // generation changes, and channels updated since their last change
  logic                     gen_known_reg;
  logic [NCH*`MW_GEN_W-1:0] gen_prev_reg;
  logic [          NCH-1:0] changed;
  logic [          NCH-1:0] changed_prev_reg;
  logic [          NCH-1:0] updated_reg;
  logic [          NCH-1:0] current;
  logic                     read_current_reg;

  always_ff @(posedge clk) begin
    gen_prev_reg <= ch_gen;
    if (!rst_n) begin
      gen_known_reg    <= 1'b0;
      changed_prev_reg <= '0;
      updated_reg      <= '0;
      read_current_reg <= 1'b0;
    end else begin
      gen_known_reg    <= 1'b1;
      changed_prev_reg <= changed;
      for (int channel = 0; channel < NCH; channel++) begin
        if (changed[channel]) updated_reg[channel] <= 1'b0;
        else if (m_upd_valid && m_upd_ch == channel) updated_reg[channel] <= 1'b1;
      end
      if (m_dump_ack) read_current_reg <= current[m_dump_sel];
    end
  end

  for (genvar channel = 0; channel < NCH; channel++) begin : g_change
    assign changed[channel] = gen_known_reg
        && ch_gen[channel*GenW+:GenW] != gen_prev_reg[channel*GenW+:GenW];
    assign current[channel] = updated_reg[channel] && !changed[channel];
  end

  // service opened by a fresh acknowledge, closed by its update
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_reg       <= 1'b0;
      stale_reg      <= 1'b0;
      open_ch_reg    <= '0;
      open_gen_reg   <= '0;
      age_reg        <= '0;
      rec_count_reg  <= '0;
      rec_length_reg <= '0;
    end else begin
      if (m_dump_ack) begin
        open_reg     <= (m_dump_gen == sel_gen);
        stale_reg    <= 1'b0;
        open_ch_reg  <= m_dump_sel;
        open_gen_reg <= m_dump_gen;
        age_reg      <= 10'd1;
      end else begin
        if (m_upd_valid) open_reg <= 1'b0;
        if (open_reg && changed[open_ch_reg]) stale_reg <= 1'b1;
        if (age_reg != 10'd1023) age_reg <= age_reg + 10'd1;
      end
      if (m_rec_valid && m_rec_first) begin
        rec_count_reg  <= 4'd1;
        rec_length_reg <= m_rec_data[19:16];
      end else if (m_rec_valid) begin
        rec_count_reg <= rec_count_reg + 4'd1;
      end
    end
  end

  // dump service; a start or an enable clear after the idle clock may have dropped the pending dump
  a_ack_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_dump_ack |-> dump_pending[m_dump_sel] || changed[m_dump_sel] || changed_prev_reg[m_dump_sel]);
  a_ack_dropped_stale :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_dump_ack && !dump_pending[m_dump_sel] |-> m_dump_gen != sel_gen);
  a_ack_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) m_dump_ack |-> !open_reg || stale_reg);
  a_ack_after_record :
  assert property (@(posedge clk) disable iff (!rst_n) m_dump_ack |-> !m_rec_valid);

  // one update per served dump, for the served channel and generation
  a_update_served :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_upd_valid |-> open_reg && m_upd_ch == open_ch_reg && m_upd_gen == open_gen_reg);
  a_update_current :
  assert property (@(posedge clk) disable iff (!rst_n) m_upd_valid |-> m_upd_gen == upd_ch_gen);
  a_update_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_upd_valid |-> !stale_reg && !changed[m_upd_ch]);
  a_update_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) open_reg && !stale_reg |-> age_reg < Budget);
  a_lock_lost_with_update :
  assert property (@(posedge clk) disable iff (!rst_n)
      |lock_lost_evt |-> m_upd_valid && lock_lost_evt == (NCH'(1) << m_upd_ch));

  // state written only for the served channel
  for (genvar channel = 0; channel < NCH; channel++) begin : g_write
    a_state_write_served :
    assert property (@(posedge clk) disable iff (!rst_n)
        commit && channel_onehot[channel] |-> m_upd_valid && m_upd_ch == channel);
  end

  // stored state is read only when updated in the dump's generation, so the RAM words are written
  a_ram_read_current :
  assert property (@(posedge clk) disable iff (!rst_n) ram_rd_en |-> read_current_reg);

  // loop status cleared from a generation change to the first update after it
  for (genvar channel = 0; channel < NCH; channel++) begin : g_status
    a_status_current :
    assert property (@(posedge clk) disable iff (!rst_n)
        !current[channel] |-> !ch_lock[channel] && !ch_fll[channel] && !ch_bitsync[channel]
        && ch_cn0[channel*Cn0W+:Cn0W] == '0);
  end

  // records
  a_record_after_update :
  assert property (@(posedge clk) disable iff (!rst_n) m_rec_first |-> m_rec_valid && $past(
      m_upd_valid
  ));
  a_record_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rec_first |-> m_rec_data[31:28] != 4'd0 && (m_rec_data[19:16] == 4'd4 || m_rec_data[19:16] == 4'd8));
  a_record_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) m_rec_valid && !m_rec_first |-> $past(
      m_rec_valid
  ) && rec_count_reg < rec_length_reg);
  a_record_complete :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      m_rec_valid
  ) && !m_rec_valid && $past(
      rst_n
  ) |-> rec_count_reg == rec_length_reg);
  a_record_budget :
  assert property (@(posedge clk) disable iff (!rst_n) m_rec_valid |-> age_reg < Budget);

endmodule

bind mw_loop_engine mw_loop_engine_chk #(
    .NCH(NCH)
) u_mw_loop_engine_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .dump_pending  (dump_pending),
    .m_dump_sel    (m_dump_sel),
    .m_dump_ack    (m_dump_ack),
    .m_dump_gen    (m_dump_gen),
    .ch_gen        (ch_gen),
    .m_upd_valid   (m_upd_valid),
    .m_upd_ch      (m_upd_ch),
    .m_upd_gen     (m_upd_gen),
    .m_rec_valid   (m_rec_valid),
    .m_rec_first   (m_rec_first),
    .m_rec_data    (m_rec_data),
    .ch_lock       (ch_lock),
    .ch_fll        (ch_fll),
    .ch_bitsync    (ch_bitsync),
    .ch_cn0        (ch_cn0),
    .lock_lost_evt (lock_lost_evt),
    .commit        (commit),
    .channel_onehot(channel_onehot),
    .ram_rd_en     (ram_rd_en)
);

module mw_loop_mode_chk (
    input logic clk,
    input logic rst_n,

    input logic                   commit,
    input logic [`MW_LMODE_W-1:0] mode_before,
    input logic [`MW_LMODE_W-1:0] mode_after,
    input logic [    `MW_NCH-1:0] lock_lost_evt
);

  // cover points
  c_serve_wide :
  cover property (@(posedge clk) disable iff (!rst_n) commit && mode_before == `MW_LMODE_WIDE);
  c_serve_narrow :
  cover property (@(posedge clk) disable iff (!rst_n) commit && mode_before == `MW_LMODE_NARROW);
  c_serve_trial :
  cover property (@(posedge clk) disable iff (!rst_n) commit && mode_before == `MW_LMODE_TRIAL);
  c_serve_locked :
  cover property (@(posedge clk) disable iff (!rst_n) commit && mode_before == `MW_LMODE_LOCKED);
  c_wide_to_narrow :
  cover property (@(posedge clk) disable iff (!rst_n)
      commit && mode_before == `MW_LMODE_WIDE && mode_after == `MW_LMODE_NARROW);
  c_narrow_to_trial :
  cover property (@(posedge clk) disable iff (!rst_n)
      commit && mode_before == `MW_LMODE_NARROW && mode_after == `MW_LMODE_TRIAL);
  c_trial_failed :
  cover property (@(posedge clk) disable iff (!rst_n)
      commit && mode_before == `MW_LMODE_TRIAL && mode_after == `MW_LMODE_NARROW);
  c_trial_locked :
  cover property (@(posedge clk) disable iff (!rst_n)
      commit && mode_before == `MW_LMODE_TRIAL && mode_after == `MW_LMODE_LOCKED);
  c_lock_lost :
  cover property (@(posedge clk) disable iff (!rst_n)
      commit && mode_before == `MW_LMODE_LOCKED && mode_after == `MW_LMODE_WIDE && |lock_lost_evt);

endmodule

bind mw_loop_engine mw_loop_mode_chk u_mw_loop_mode_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .commit       (m_upd_valid),
    .mode_before  (u_seq.u_lock.mode_start_reg),
    .mode_after   (u_seq.u_lock.mode_reg),
    .lock_lost_evt(lock_lost_evt)
);
