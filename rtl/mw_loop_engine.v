`include "mw_defs.vh"

module mw_loop_engine #(
    parameter NCH = `MW_NCH
) (
    input wire clk,
    input wire rst_n,

    input  wire [       NCH-1:0] dump_pending,
    output wire [  `MW_CH_W-1:0] m_dump_sel,
    output wire                  m_dump_ack,
    input  wire [ `MW_ACC_W-1:0] m_dump_ie,
    input  wire [ `MW_ACC_W-1:0] m_dump_qe,
    input  wire [ `MW_ACC_W-1:0] m_dump_ip,
    input  wire [ `MW_ACC_W-1:0] m_dump_qp,
    input  wire [ `MW_ACC_W-1:0] m_dump_il,
    input  wire [ `MW_ACC_W-1:0] m_dump_ql,
    input  wire [`MW_TICK_W-1:0] m_dump_tx_tick,
    input  wire [ `MW_GEN_W-1:0] m_dump_gen,
    input  wire                  m_dump_first,
    input  wire [ `MW_NCO_W-1:0] m_dump_init_carr,
    input  wire [ `MW_NCO_W-1:0] m_dump_init_code,

    output wire                 m_upd_valid,
    output wire [ `MW_CH_W-1:0] m_upd_ch,
    output wire [`MW_GEN_W-1:0] m_upd_gen,
    output wire [`MW_NCO_W-1:0] m_upd_carr,
    output wire [`MW_NCO_W-1:0] m_upd_code,

    input wire [NCH*`MW_GEN_W-1:0] ch_gen,

    input wire [`MW_GAIN_W-1:0] cfg_pll_k1,
    input wire [`MW_GAIN_W-1:0] cfg_pll_k2,
    input wire [`MW_GAIN_W-1:0] cfg_pll_k3,
    input wire [`MW_GAIN_W-1:0] cfg_fll_k1,
    input wire [`MW_GAIN_W-1:0] cfg_fll_k2,
    input wire [`MW_GAIN_W-1:0] cfg_dll_k,
    input wire [          31:0] cfg_lock,
    input wire [          31:0] cfg_cn0,
    input wire [       NCH-1:0] cfg_nav_raw,

    output wire        m_rec_valid,
    output wire        m_rec_first,
    output wire [31:0] m_rec_data,

    output wire [          NCH-1:0] ch_lock,
    output wire [          NCH-1:0] ch_fll,
    output wire [          NCH-1:0] ch_bitsync,
    output wire [NCH*`MW_CN0_W-1:0] ch_cn0,
    output wire [          NCH-1:0] lock_lost_evt
);

  localparam STATE_W = 672;
  localparam GAIN_USED = 21;
  localparam CH_W = `MW_CH_W;
  localparam GEN_W = `MW_GEN_W;
  localparam LAST_INDEX = NCH - 1;
  localparam [CH_W-1:0] LAST_CH = LAST_INDEX[CH_W-1:0];
  localparam ACC_W = `MW_ACC_W;
  localparam OUTSIDE_W = `MW_FLL_OUTSIDE_W;
  localparam REC_WORDS = `MW_REC_MAX_WORDS;
  localparam [3:0] REC_NAV = 4'd1;
  localparam [3:0] REC_RAW = 4'd2;
  localparam [3:0] NAV_WORDS = 4'd4;
  localparam [3:0] RAW_WORDS = 4'd8;

  // service states
  localparam [2:0] SV_IDLE = 3'd0;
  localparam [2:0] SV_SELECT = 3'd1;
  localparam [2:0] SV_CAPTURE = 3'd2;
  localparam [2:0] SV_READ = 3'd3;
  localparam [2:0] SV_RUN = 3'd4;
  localparam [2:0] SV_COMMIT = 3'd5;
  localparam [2:0] SV_WRITE = 3'd6;
  localparam [2:0] SV_RECORD = 3'd7;

  // state RAM, one block of words a channel, filled exactly by the state
  localparam STATE_WORDS = STATE_W / 32;
  localparam RAM_WORDS = NCH * STATE_WORDS;
  localparam RAM_AW = $clog2(RAM_WORDS);
  localparam RAM_DEPTH = 1 << RAM_AW;
  localparam WORD_W = 5;
  localparam LAST_WORD_INDEX = STATE_WORDS - 1;
  localparam [WORD_W-1:0] LAST_WORD = LAST_WORD_INDEX[WORD_W-1:0];
  localparam [WORD_W-1:0] READ_DONE = STATE_WORDS[WORD_W-1:0];

  reg     [               2:0] service_reg;
  reg     [          CH_W-1:0] next_reg;
  reg     [          CH_W-1:0] channel_reg;
  reg                          start_reg;
  reg                          seed_reg;
  reg                          stale_reg;

  // captured dump and the register values of its capture clock
  reg     [     GAIN_USED-1:0] pll_k1_reg;
  reg     [     GAIN_USED-1:0] pll_k2_reg;
  reg     [     GAIN_USED-1:0] pll_k3_reg;
  reg     [     GAIN_USED-1:0] fll_k1_reg;
  reg     [     GAIN_USED-1:0] fll_k2_reg;
  reg     [     GAIN_USED-1:0] dll_k_reg;
  reg     [              27:0] lock_cfg_reg;
  reg     [               2:0] cn0_win_reg;
  reg     [               7:0] bitsync_n_reg;
  reg                          raw_mode_reg;
  reg     [         ACC_W-1:0] ie_reg;
  reg     [         ACC_W-1:0] qe_reg;
  reg     [         ACC_W-1:0] ip_reg;
  reg     [         ACC_W-1:0] qp_reg;
  reg     [         ACC_W-1:0] il_reg;
  reg     [         ACC_W-1:0] ql_reg;
  reg     [    `MW_TICK_W-1:0] tx_reg;
  reg     [         GEN_W-1:0] gen_reg;
  reg     [     `MW_NCO_W-1:0] init_carr_reg;
  reg     [     `MW_NCO_W-1:0] init_code_reg;

  // per-channel state
  reg     [        RAM_AW-1:0] base_reg;
  reg     [        WORD_W-1:0] word_reg;
  reg     [STATE_WORDS*32-1:0] state_buf_reg;
  reg     [           NCH-1:0] valid_reg;
  reg     [     NCH*GEN_W-1:0] gen_seen_reg;
  reg     [         GEN_W-1:0] gen_mem       [0:NCH-1];
  reg     [           NCH-1:0] locked_mem;
  reg     [           NCH-1:0] fll_mem;
  reg     [           NCH-1:0] bitsync_mem;
  reg     [     `MW_CN0_W-1:0] cn0_mem       [0:NCH-1];

  // the count of readings beyond a quarter cycle has no room in the state words
  reg     [     OUTSIDE_W-1:0] outside_mem   [0:NCH-1];

  // round-robin choice from the search start
  // the pending flags are read padded to 2^CH_W entries, so a start past the last channel reads 0
  reg     [     (1<<CH_W)-1:0] pending_slots;
  reg     [          CH_W-1:0] pick;
  reg                          pick_found;
  integer                      offset;
  integer                      candidate;
  always @(*) begin
    pending_slots = {{((1 << CH_W) - NCH) {1'b0}}, dump_pending};
    pick = {CH_W{1'b0}};
    pick_found = 1'b0;
    for (offset = NCH - 1; offset >= 0; offset = offset - 1) begin
      candidate = offset + {{(32 - CH_W) {1'b0}}, next_reg};
      if (candidate >= NCH) candidate = candidate - NCH;
      if (pending_slots[candidate[CH_W-1:0]]) begin
        pick = candidate[CH_W-1:0];
        pick_found = 1'b1;
      end
    end
  end

  // generation of the served channel and of the dump
  reg [GEN_W-1:0] served_gen_now;
  integer gen_index;
  always @(*) begin
    served_gen_now = {GEN_W{1'b0}};
    for (gen_index = 0; gen_index < NCH; gen_index = gen_index + 1) begin
      if (channel_reg == gen_index[CH_W-1:0]) served_gen_now = ch_gen[gen_index*GEN_W+:GEN_W];
    end
  end

  reg [NCH-1:0] channel_onehot;
  integer onehot_index;
  always @(*) begin
    for (onehot_index = 0; onehot_index < NCH; onehot_index = onehot_index + 1) begin
      channel_onehot[onehot_index] = (channel_reg == onehot_index[CH_W-1:0]);
    end
  end

  reg stored_valid;
  reg [GEN_W-1:0] stored_gen;
  reg [OUTSIDE_W-1:0] stored_outside;
  reg raw_now;
  integer read_index;
  always @(*) begin
    stored_valid = 1'b0;
    stored_gen = {GEN_W{1'b0}};
    stored_outside = {OUTSIDE_W{1'b0}};
    raw_now = 1'b0;
    for (read_index = 0; read_index < NCH; read_index = read_index + 1) begin
      if (channel_onehot[read_index]) begin
        stored_valid = valid_reg[read_index];
        stored_gen = gen_mem[read_index];
        stored_outside = outside_mem[read_index];
        raw_now = cfg_nav_raw[read_index];
      end
    end
  end

  // generation changes, seen in the first clock of the new value
  reg [NCH-1:0] gen_change;
  integer change_index;
  always @(*) begin
    for (change_index = 0; change_index < NCH; change_index = change_index + 1) begin
      gen_change[change_index] = (ch_gen[change_index*GEN_W+:GEN_W]
          != gen_seen_reg[change_index*GEN_W+:GEN_W]);
    end
  end

  always @(posedge clk) begin
    gen_seen_reg <= ch_gen;
  end

  wire served_change = |(gen_change & channel_onehot);

  wire [RAM_AW-1:0] channel_base = channel_reg * STATE_WORDS[RAM_AW-1:0];
  wire dump_fresh = (m_dump_gen == served_gen_now);
  wire result_fresh = (gen_reg == served_gen_now);
  wire stored_match = stored_valid && (stored_gen == m_dump_gen);

  wire seq_done;
  wire [STATE_W-1:0] seq_state;
  wire [OUTSIDE_W-1:0] seq_outside;
  wire [`MW_NCO_W-1:0] seq_carr;
  wire [`MW_NCO_W-1:0] seq_code;
  wire seq_locked;
  wire seq_fll;
  wire seq_bitsync;
  wire [`MW_CN0_W-1:0] seq_cn0;
  wire seq_lock_lost;
  wire seq_nav_push;
  wire [22:0] seq_nav_i;
  wire [22:0] seq_nav_q;

  // gain mantissa and shift only; the upper bits are ignored
  wire unused_cfg = &{1'b0, cfg_pll_k1[`MW_GAIN_W-1:GAIN_USED], cfg_pll_k2[`MW_GAIN_W-1:GAIN_USED],
                      cfg_pll_k3[`MW_GAIN_W-1:GAIN_USED], cfg_fll_k1[`MW_GAIN_W-1:GAIN_USED],
                      cfg_fll_k2[`MW_GAIN_W-1:GAIN_USED], cfg_dll_k[`MW_GAIN_W-1:GAIN_USED],
                      cfg_lock[31:28], cfg_cn0[31:16], cfg_cn0[7:3]};

  mw_loop_seq #(
      .STATE_W  (STATE_W),
      .GAIN_USED(GAIN_USED)
  ) u_seq (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start_reg),
      .seed         (seed_reg),
      .dump_ie      (ie_reg),
      .dump_qe      (qe_reg),
      .dump_ip      (ip_reg),
      .dump_qp      (qp_reg),
      .dump_il      (il_reg),
      .dump_ql      (ql_reg),
      .init_carr    (init_carr_reg),
      .init_code    (init_code_reg),
      .dump_tx_low  (tx_reg[7:0]),
      .state_in     (state_buf_reg),
      .outside_in   (stored_outside),
      .cfg_pll_k1   (pll_k1_reg),
      .cfg_pll_k2   (pll_k2_reg),
      .cfg_pll_k3   (pll_k3_reg),
      .cfg_fll_k1   (fll_k1_reg),
      .cfg_fll_k2   (fll_k2_reg),
      .cfg_dll_k    (dll_k_reg),
      .cfg_lock     (lock_cfg_reg),
      .cfg_cn0_win  (cn0_win_reg),
      .cfg_bitsync_n(bitsync_n_reg),
      .done         (seq_done),
      .state_out    (seq_state),
      .outside_out  (seq_outside),
      .upd_carr     (seq_carr),
      .upd_code     (seq_code),
      .locked       (seq_locked),
      .fll          (seq_fll),
      .bitsync      (seq_bitsync),
      .cn0          (seq_cn0),
      .lock_lost    (seq_lock_lost),
      .nav_push     (seq_nav_push),
      .nav_i        (seq_nav_i),
      .nav_q        (seq_nav_q)
  );

  // record of the committed dump
  wire commit = (service_reg == SV_COMMIT) && result_fresh && !stale_reg;
  wire record_start = commit && (raw_mode_reg || seq_nav_push);
  wire [3:0] record_type = raw_mode_reg ? REC_RAW : REC_NAV;
  wire [3:0] record_length = raw_mode_reg ? RAW_WORDS : NAV_WORDS;
  wire [31:0] record_header = {record_type, channel_reg, gen_reg, record_length, tx_reg[47:32]};
  wire [31:0] record_word2 = raw_mode_reg ? {{(32 - ACC_W) {ie_reg[ACC_W-1]}}, ie_reg}
      : {{9{seq_nav_i[22]}}, seq_nav_i};
  wire [31:0] record_word3 = raw_mode_reg ? {{(32 - ACC_W) {qe_reg[ACC_W-1]}}, qe_reg}
      : {{9{seq_nav_q[22]}}, seq_nav_q};
  wire [REC_WORDS*32-1:0] record_words = {
    {{(32 - ACC_W) {ql_reg[ACC_W-1]}}, ql_reg},
    {{(32 - ACC_W) {il_reg[ACC_W-1]}}, il_reg},
    {{(32 - ACC_W) {qp_reg[ACC_W-1]}}, qp_reg},
    {{(32 - ACC_W) {ip_reg[ACC_W-1]}}, ip_reg},
    record_word3,
    record_word2,
    tx_reg[31:0],
    record_header
  };
  wire record_busy;

  mw_loop_record #(
      .WORDS(REC_WORDS)
  ) u_record (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (record_start),
      .length     (record_length),
      .words      (record_words),
      .m_rec_valid(m_rec_valid),
      .m_rec_first(m_rec_first),
      .m_rec_data (m_rec_data),
      .busy       (record_busy)
  );

  // dump service
  always @(posedge clk) begin
    if (!rst_n) begin
      service_reg <= SV_IDLE;
      next_reg <= {CH_W{1'b0}};
      channel_reg <= {CH_W{1'b0}};
      start_reg <= 1'b0;
      seed_reg <= 1'b0;
      base_reg <= {RAM_AW{1'b0}};
      word_reg <= {WORD_W{1'b0}};
    end else begin
      start_reg <= 1'b0;
      case (service_reg)
        SV_IDLE: begin
          if (pick_found) begin
            channel_reg <= pick;
            next_reg <= (pick == LAST_CH) ? {CH_W{1'b0}} : pick + 1'b1;
            service_reg <= SV_SELECT;
          end
        end
        SV_SELECT: begin
          base_reg <= channel_base;
          service_reg <= SV_CAPTURE;
        end
        SV_CAPTURE: begin
          word_reg <= {WORD_W{1'b0}};
          if (dump_fresh) begin
            seed_reg <= m_dump_first || !stored_match;
            service_reg <= SV_READ;
          end else begin
            service_reg <= SV_IDLE;
          end
        end
        SV_READ: begin
          word_reg <= word_reg + 1'b1;
          if (word_reg == READ_DONE) begin
            start_reg   <= 1'b1;
            service_reg <= SV_RUN;
          end
        end
        SV_RUN: if (seq_done) service_reg <= SV_COMMIT;
        SV_COMMIT: begin
          word_reg <= {WORD_W{1'b0}};
          service_reg <= commit ? SV_WRITE : SV_IDLE;
        end
        SV_WRITE: begin
          word_reg <= word_reg + 1'b1;
          if (word_reg == LAST_WORD) service_reg <= record_busy ? SV_RECORD : SV_IDLE;
        end
        SV_RECORD: if (!record_busy) service_reg <= SV_IDLE;
        default: service_reg <= SV_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (service_reg == SV_CAPTURE) begin
      ie_reg <= m_dump_ie;
      qe_reg <= m_dump_qe;
      ip_reg <= m_dump_ip;
      qp_reg <= m_dump_qp;
      il_reg <= m_dump_il;
      ql_reg <= m_dump_ql;
      tx_reg <= m_dump_tx_tick;
      gen_reg <= m_dump_gen;
      init_carr_reg <= m_dump_init_carr;
      init_code_reg <= m_dump_init_code;
      pll_k1_reg <= cfg_pll_k1[GAIN_USED-1:0];
      pll_k2_reg <= cfg_pll_k2[GAIN_USED-1:0];
      pll_k3_reg <= cfg_pll_k3[GAIN_USED-1:0];
      fll_k1_reg <= cfg_fll_k1[GAIN_USED-1:0];
      fll_k2_reg <= cfg_fll_k2[GAIN_USED-1:0];
      dll_k_reg <= cfg_dll_k[GAIN_USED-1:0];
      lock_cfg_reg <= cfg_lock[27:0];
      cn0_win_reg <= cfg_cn0[2:0];
      bitsync_n_reg <= cfg_cn0[15:8];
      raw_mode_reg <= raw_now;
    end
  end

  // state words: read before the run unless the dump seeds, written after a commit
  wire [STATE_WORDS*32-1:0] state_words = seq_state;
  wire ram_rd_en = (service_reg == SV_READ) && (word_reg < READ_DONE) && !seed_reg;
  wire [WORD_W-1:0] read_word = LAST_WORD - word_reg;
  wire [RAM_AW-1:0] ram_rd_addr = base_reg + {{(RAM_AW - WORD_W) {1'b0}}, read_word};
  wire ram_wr_en = (service_reg == SV_WRITE);
  wire [RAM_AW-1:0] ram_wr_addr = base_reg + {{(RAM_AW - WORD_W) {1'b0}}, word_reg};
  wire [31:0] ram_rd_data;
  reg [31:0] ram_wr_data;
  integer word_index;
  always @(*) begin
    ram_wr_data = state_words[31:0];
    for (word_index = 0; word_index < STATE_WORDS; word_index = word_index + 1) begin
      if (word_reg == word_index[WORD_W-1:0]) ram_wr_data = state_words[word_index*32+:32];
    end
  end

  mw_ram_2p #(
      .DEPTH     (RAM_DEPTH),
      .WIDTH     (32),
      .ADDR_WIDTH(RAM_AW)
  ) u_state_ram (
      .clk    (clk),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data)
  );

  always @(posedge clk) begin
    if ((service_reg == SV_READ) && (word_reg != {WORD_W{1'b0}})) begin
      for (word_index = 0; word_index < STATE_WORDS; word_index = word_index + 1) begin
        if (word_reg == READ_DONE - word_index[WORD_W-1:0])
          state_buf_reg[word_index*32+:32] <= ram_rd_data;
      end
    end
  end

  // A generation change of the served channel after the capture clock drops the
  // result, also when sixteen changes bring ch_gen back to the dump's generation.
  always @(posedge clk) begin
    if (!rst_n) begin
      stale_reg <= 1'b0;
    end else if (service_reg == SV_CAPTURE) begin
      stale_reg <= 1'b0;
    end else if (served_change) begin
      stale_reg <= 1'b1;
    end
  end

  // channel state write at commit, invalid from a generation change
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {NCH{1'b0}};
    end else begin
      valid_reg <= (valid_reg & ~gen_change) | (commit ? channel_onehot : {NCH{1'b0}});
    end
  end

  integer channel;
  always @(posedge clk) begin
    for (channel = 0; channel < NCH; channel = channel + 1) begin
      if (commit && channel_onehot[channel]) begin
        gen_mem[channel]     <= gen_reg;
        cn0_mem[channel]     <= seq_cn0;
        outside_mem[channel] <= seq_outside;
        locked_mem[channel]  <= seq_locked;
        fll_mem[channel]     <= seq_fll;
        bitsync_mem[channel] <= seq_bitsync;
      end
    end
  end

  // channel outputs, zero while the stored state is of another generation
  genvar output_index;
  generate
    for (output_index = 0; output_index < NCH; output_index = output_index + 1) begin : g_out
      wire current = valid_reg[output_index]
          && (gen_mem[output_index] == ch_gen[output_index*GEN_W+:GEN_W]);
      assign ch_lock[output_index] = current && locked_mem[output_index];
      assign ch_fll[output_index] = current && fll_mem[output_index];
      assign ch_bitsync[output_index] = current && bitsync_mem[output_index];
      assign ch_cn0[output_index*`MW_CN0_W+:`MW_CN0_W] = current ? cn0_mem[output_index]
          : {`MW_CN0_W{1'b0}};
      assign lock_lost_evt[output_index] = commit && seq_lock_lost && channel_onehot[output_index];
    end
  endgenerate

  assign m_dump_sel = channel_reg;
  assign m_dump_ack = (service_reg == SV_CAPTURE);
  assign m_upd_valid = commit;
  assign m_upd_ch = channel_reg;
  assign m_upd_gen = gen_reg;
  assign m_upd_carr = seq_carr;
  assign m_upd_code = seq_code;

endmodule
