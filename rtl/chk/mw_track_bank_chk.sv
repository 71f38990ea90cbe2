`include "mw_defs.vh"

module mw_track_bank_chk #(
    parameter NREQ = `MW_NCH + 2
) (
    input logic clk,
    input logic rst_n,

    input logic [NREQ-1:0] rd_req,
    input logic [NREQ-1:0] rd_gnt,

    input logic s_code_rvalid,
    input logic s_acq_rvalid,
    input logic host_req_reg,
    input logic [NREQ-1:0] gnt1_reg,
    input logic acq_req_reg,

    input logic epoch_stb,
    input logic latch_done,
    input logic [`MW_NCH-1:0] ho_drop_evt,
    input logic host_v2_reg,
    input logic [`MW_CH_W-1:0] host_ch2_reg,
    input logic ho_v2_reg,
    input logic [`MW_CH_W-1:0] ho_ch2_reg,

    input logic [`MW_AID_REM_W-1:0] aid_rem_reg,
    input logic [`MW_AID_REM_W-1:0] rem_acc_reg,

    input logic [`MW_TICK_W-1:0] tick,
    input logic                  smp_valid,
    input logic                  sample_used,
    input logic [   `MW_NCH-1:0] ch_lagged,
    input logic [   `MW_NCH-1:0] ch_meas_valid,
    input logic [   `MW_NCH-1:0] ch_enable,
    input logic [   `MW_NCH-1:0] ch_running,
    input logic [   `MW_NCH-1:0] load_host,
    input logic [   `MW_NCH-1:0] load_ho,
    input logic [`MW_TICK_W-1:0] s_start_tick,
    input logic [`MW_TICK_W-1:0] s_ho_tick,

    input logic [`MW_NCH-1:0] overrun_evt,
    input logic [`MW_NCH-1:0] deadline_evt,
    input logic [`MW_NCH-1:0] start_err_evt,
    input logic [`MW_NCH-1:0] txc_refuse_evt,
    input logic s_txc_valid,
    input logic [`MW_CH_W-1:0] s_txc_ch,
    input logic [`MW_GEN_W-1:0] s_txc_gen,
    input logic [`MW_NCH*`MW_GEN_W-1:0] ch_gen
);

  // longest wait of a requester, in clocks without a grant
  localparam WAIT_MAX = NREQ;
  localparam HOST_MAX = NREQ + 1;

  logic [4:0] wait_count[NREQ];
  logic [4:0] host_count;
  logic [4:0] acq_count;
  logic host_out;
  logic acq_out;

  assign host_out = host_req_reg || gnt1_reg[NREQ-2];
  assign acq_out  = acq_req_reg || gnt1_reg[NREQ-1];

  always_ff @(posedge clk) begin
    for (int i = 0; i < NREQ; i++) begin
      if (!rst_n || !rd_req[i] || rd_gnt[i]) begin
        wait_count[i] <= '0;
      end else if (wait_count[i] != '1) begin
        wait_count[i] <= wait_count[i] + 5'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || s_code_rvalid || !host_out) begin
      host_count <= '0;
    end else if (host_count != '1) begin
      host_count <= host_count + 5'd1;
    end
    if (!rst_n || s_acq_rvalid || !acq_out) begin
      acq_count <= '0;
    end else if (acq_count != '1) begin
      acq_count <= acq_count + 5'd1;
    end
  end

  // arbiter
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rd_gnt));
  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (rd_gnt & ~rd_req) == '0);
  a_grant_when_asked :
  assert property (@(posedge clk) disable iff (!rst_n) |rd_req |-> |rd_gnt);

  generate
    for (genvar i = 0; i < NREQ; i++) begin : g_wait
      a_served_in_bound :
      assert property (@(posedge clk) disable iff (!rst_n) rd_req[i] |-> wait_count[i] < WAIT_MAX);
    end
  endgenerate

  // host and acquisition reads answered in bound
  a_host_answer :
  assert property (@(posedge clk) disable iff (!rst_n) host_out |-> host_count < HOST_MAX);
  a_acq_answer :
  assert property (@(posedge clk) disable iff (!rst_n) acq_out |-> acq_count < HOST_MAX);
  a_host_one_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) !(host_req_reg && gnt1_reg[NREQ-2]));
  a_acq_one_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) !(acq_req_reg && gnt1_reg[NREQ-1]));

  // channels of the records decided in the clock before
  logic [`MW_NCH-1:0] decided;
  always_ff @(posedge clk) begin
    for (int c = 0; c < `MW_NCH; c++) begin
      decided[c] <= (ho_v2_reg && ho_ch2_reg == c) || (host_v2_reg && host_ch2_reg == c);
    end
  end

  // strobes and remainder
  a_latch_done :
  assert property (@(posedge clk) disable iff (!rst_n) epoch_stb |=> latch_done);
  a_ho_drop_decided :
  assert property (@(posedge clk) disable iff (!rst_n) (ho_drop_evt & ~decided) == '0);
  a_ho_drop_two_channels :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(ho_drop_evt) <= 2);
  a_remainder_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      aid_rem_reg < `MW_AID_DIV && rem_acc_reg < `MW_AID_DIV |=> rem_acc_reg < `MW_AID_DIV);


  // start sample: the first used sample at or after the start tick on the
  // time scale of the record's clock, whatever time steps come between
  localparam TICK_W = `MW_TICK_W;
  localparam int SlotClocks = 5;
  logic [TICK_W-1:0] tick_p1;
  logic [TICK_W-1:0] tick_p2;
  logic [TICK_W-1:0] host_tick_p1;
  logic [TICK_W-1:0] host_tick_p2;
  logic [TICK_W-1:0] ho_tick_p1;
  logic [TICK_W-1:0] ho_tick_p2;

  always_ff @(posedge clk) begin
    tick_p1 <= tick;
    tick_p2 <= tick_p1;
    host_tick_p1 <= s_start_tick;
    host_tick_p2 <= host_tick_p1;
    ho_tick_p1 <= s_ho_tick;
    ho_tick_p2 <= ho_tick_p1;
  end

  // waiting, due and late are kept outside the generate block because Verilator
  // shares the delayed copy behind |=> and $past of a block-local signal among
  // all iterations, so every channel would be checked against channel 0
  logic [`MW_NCH-1:0] waiting;
  logic [`MW_NCH-1:0] due;
  logic [`MW_NCH-1:0] late;

  generate
    for (genvar c = 0; c < `MW_NCH; c++) begin : g_start
      logic [TICK_W-1:0] scale_now;
      logic [TICK_W-1:0] start_at;
      logic [TICK_W-1:0] since;

      assign since   = scale_now - start_at;
      assign due[c]  = !since[TICK_W-1];
      assign late[c] = due[c] && since >= TICK_W'(SlotClocks);

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          waiting[c] <= 1'b0;
        end else if (load_host[c] || load_ho[c]) begin
          waiting[c] <= 1'b1;
        end else if (!ch_enable[c] || ch_running[c]) begin
          waiting[c] <= 1'b0;
        end
        if (load_host[c] || load_ho[c]) begin
          scale_now <= tick_p2 + TICK_W'(3);
          start_at  <= load_host[c] ? host_tick_p2 : ho_tick_p2;
        end else begin
          scale_now <= scale_now + TICK_W'(1);
        end
      end

      a_start_sample :
      assert property (@(posedge clk) disable iff (!rst_n)
          waiting[c] && sample_used && ch_enable[c] && !load_host[c] && !load_ho[c] |=>
          ch_running[c] == $past(
          due[c]
      ));
    end
  endgenerate

  // missed samples: the checker keeps its own clocks since the last used
  // sample, from reset, and its own enable history; a missed sample marks
  // running and waiting channels, and a start sample a whole slot or more
  // after its start tick is late
  logic               used_d;
  logic               used_seen;
  logic [        4:0] used_since;
  logic               used_now;
  logic               missed;
  logic [`MW_NCH-1:0] enable_d;
  logic [`MW_NCH-1:0] lag_mark;
  logic [`MW_NCH-1:0] gen_moved;

  assign used_now = smp_valid && !used_d;
  assign missed   = (smp_valid && used_d) || (used_now && used_seen && used_since != SlotClocks);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used_d <= 1'b0;
      used_seen <= 1'b0;
      used_since <= '0;
      enable_d <= '0;
    end else begin
      used_d   <= used_now;
      enable_d <= ch_enable;
      if (used_now) begin
        used_seen  <= 1'b1;
        used_since <= 5'd1;
      end else if (used_since != '1) begin
        used_since <= used_since + 5'd1;
      end
    end
  end

  always_comb begin
    for (int channel = 0; channel < `MW_NCH; channel++) begin
      lag_mark[channel] = ch_enable[channel] && !load_host[channel] && !load_ho[channel] &&
          ((missed && (ch_running[channel] || waiting[channel])) ||
           (sample_used && waiting[channel] && late[channel]));
      gen_moved[channel] = (enable_d[channel] && !ch_enable[channel]) || load_host[channel] ||
          load_ho[channel];
    end
  end

  a_used_sample :
  assert property (@(posedge clk) disable iff (!rst_n) sample_used == used_now);
  a_lagged_started :
  assert property (@(posedge clk) disable iff (!rst_n) (ch_lagged & ~(ch_running | waiting)) == '0);

  generate
    for (genvar c = 0; c < `MW_NCH; c++) begin : g_lagged
      a_lag_marked :
      assert property (@(posedge clk) disable iff (!rst_n) lag_mark[c] |=> ch_lagged[c]);
      a_lag_cleared :
      assert property (@(posedge clk) disable iff (!rst_n) gen_moved[c] |=> !ch_lagged[c]);
      a_lag_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          ch_lagged[c] && !gen_moved[c] |=> ch_lagged[c]);
      a_lag_only_marked :
      assert property (@(posedge clk) disable iff (!rst_n)
          !ch_lagged[c] && !lag_mark[c] |=> !ch_lagged[c]);
      a_lag_not_measured :
      assert property (@(posedge clk) disable iff (!rst_n)
          epoch_stb && (ch_lagged[c] || lag_mark[c]) |=> !ch_meas_valid[c]);
    end
  endgenerate

  // cover points
  localparam int GenW = `MW_GEN_W;

  logic [`MW_NCH*GenW-1:0] cover_gen_reg;
  logic [     `MW_NCH-1:0] gen_wrap;
  logic                    txc_current;

  always_ff @(posedge clk) begin
    cover_gen_reg <= ch_gen;
  end

  always_comb begin
    for (int channel = 0; channel < `MW_NCH; channel++) begin
      gen_wrap[channel] = ch_gen[channel*GenW+:GenW] == '0 && cover_gen_reg[channel*GenW+:GenW] == '1;
    end
  end

  assign txc_current = s_txc_valid && s_txc_gen == ch_gen[s_txc_ch*GenW+:GenW];

  c_dump_overrun :
  cover property (@(posedge clk) disable iff (!rst_n) |overrun_evt);
  c_txc_accepted :
  cover property (@(posedge clk) disable iff (!rst_n) txc_current);
  c_txc_refused :
  cover property (@(posedge clk) disable iff (!rst_n) |txc_refuse_evt);
  c_gen_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && |gen_wrap);
  c_start_refused :
  cover property (@(posedge clk) disable iff (!rst_n) |start_err_evt);
  c_deadline_missed :
  cover property (@(posedge clk) disable iff (!rst_n) |deadline_evt);
  c_handover_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) |ho_drop_evt);
  c_code_reads_meet :
  cover property (@(posedge clk) disable iff (!rst_n) rd_req[NREQ-2] && rd_req[NREQ-1]);

endmodule

bind mw_track_bank mw_track_bank_chk u_mw_track_bank_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .rd_req       (rd_req),
    .rd_gnt       (rd_gnt),
    .s_code_rvalid(s_code_rvalid),
    .s_acq_rvalid (s_acq_rvalid),
    .host_req_reg (host_req_reg),
    .gnt1_reg     (gnt1_reg),
    .acq_req_reg  (acq_req_reg),
    .epoch_stb    (epoch_stb),
    .latch_done   (latch_done),
    .ho_drop_evt  (ho_drop_evt),
    .host_v2_reg  (host_v2_reg),
    .host_ch2_reg (host_ch2_reg),
    .ho_v2_reg    (ho_v2_reg),
    .ho_ch2_reg   (ho_ch2_reg),
    .aid_rem_reg  (aid_rem_reg),
    .rem_acc_reg  (rem_acc_reg),
    .tick         (tick),
    .smp_valid    (smp_valid),
    .sample_used  (sample_used),
    .ch_lagged    (ch_lagged),
    .ch_meas_valid(ch_meas_valid),
    .ch_enable    (ch_enable),
    .ch_running   (ch_running),
    .load_host    (load_host),
    .load_ho      (load_ho),
    .s_start_tick (s_start_tick),
    .s_ho_tick    (s_ho_tick),

    .overrun_evt   (overrun_evt),
    .deadline_evt  (deadline_evt),
    .start_err_evt (start_err_evt),
    .txc_refuse_evt(txc_refuse_evt),
    .s_txc_valid   (s_txc_valid),
    .s_txc_ch      (s_txc_ch),
    .s_txc_gen     (s_txc_gen),
    .ch_gen        (ch_gen)
);
