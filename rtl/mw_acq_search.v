`include "mw_defs.vh"

module mw_acq_search #(
    parameter MS = `MW_ACQ_MS
) (
    input wire clk,
    input wire rst_n,

    input wire abort,

    input  wire                       s_pass_valid,
    output wire                       s_pass_ready,
    input  wire [`MW_ACQ_PHASE_W-1:0] s_pass_k0,
    input  wire [               31:0] s_pass_word,
    input  wire [  `MW_ACQ_BIN_W-1:0] s_pass_tag,
    input  wire                       s_pass_first,
    input  wire                       s_pass_last,
    input  wire                       s_pass_main,

    output wire [`MW_CHIP_W-1:0] code_chip,
    input  wire                  code_bit,

    output wire                           ram_rd,
    output wire [    `MW_ACQ_CAPT_AW-1:0] ram_addr,
    input  wire [`MW_ACQ_CAPT_WORD_W-1:0] ram_rdata,

    output wire                                    dump_valid,
    output wire [`MW_ACQ_TAPS*2*`MW_ACQ_ACC_W-1:0] dump_sums,
    output wire                                    dump_ms_first,
    output wire                                    dump_ms_last,
    output wire [             `MW_ACQ_PHASE_W-1:0] dump_k0,
    output wire [               `MW_ACQ_BIN_W-1:0] dump_tag,
    output wire                                    dump_first,
    output wire                                    dump_last,
    output wire                                    dump_main,

    output wire busy
);

  localparam TAPS = `MW_ACQ_TAPS;
  localparam ACC_W = `MW_ACQ_ACC_W;
  localparam WIPE_W = `MW_ACQ_WIPE_W;
  localparam SMP_W = `MW_ACQ_SMP_W;
  localparam PHASE_W = `MW_ACQ_PHASE_W;
  localparam BIN_W = `MW_ACQ_BIN_W;
  localparam AW = `MW_ACQ_CAPT_AW;
  localparam MS_SAMPLES = `MW_ACQ_MS_SAMPLES;
  localparam SAMPLES = MS_SAMPLES * MS;
  localparam WORDS = (SAMPLES + `MW_ACQ_DECIM - 1) / `MW_ACQ_DECIM;
  localparam T_W = 14;
  localparam MS_W = 3;
  localparam PROD_W = 2 * SMP_W;

  // pass schedule in clocks after the pass is taken: taps load in clocks
  // 0 to TAPS-1, sample n is fed at TAPS-2+n, wiped at TAPS-1+n and summed
  // at TAPS+n
  localparam [T_W-1:0] T_READ_FIRST = TAPS - 4;
  localparam [T_W-1:0] T_READ_LAST = TAPS - 4 + 8 * (WORDS - 1);
  localparam [T_W-1:0] T_FEED_FIRST = TAPS - 2;
  localparam [T_W-1:0] T_FEED_LAST = TAPS - 3 + SAMPLES;
  localparam [T_W-1:0] T_LAST = TAPS - 1 + SAMPLES;
  localparam [PHASE_W-1:0] HALF_LAST = `MW_ACQ_PHASES - 1;
  localparam [PHASE_W-1:0] POS_LAST = MS_SAMPLES - 1;
  localparam [MS_W-1:0] MS_LAST = MS - 1;

  reg                active_reg;
  reg  [    T_W-1:0] t_reg;
  reg  [PHASE_W-1:0] half_reg;
  reg  [       31:0] wipe_word_reg;
  reg  [PHASE_W-1:0] k0_reg;
  reg  [  BIN_W-1:0] tag_reg;
  reg                first_reg;
  reg                last_reg;
  reg                main_reg;
  reg  [   TAPS-1:0] tap_reg;

  wire               last_clock = active_reg && (t_reg == T_LAST);
  wire               take = s_pass_valid && s_pass_ready;

  assign s_pass_ready = (!active_reg || last_clock) && !abort;

  // pass sequence
  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
      t_reg      <= {T_W{1'b0}};
    end else if (abort) begin
      active_reg <= 1'b0;
    end else if (take) begin
      active_reg <= 1'b1;
      t_reg      <= {T_W{1'b0}};
    end else if (last_clock) begin
      active_reg <= 1'b0;
    end else if (active_reg) begin
      t_reg <= t_reg + {{(T_W - 1) {1'b0}}, 1'b1};
    end
  end

  always @(posedge clk) begin
    if (take) begin
      wipe_word_reg <= s_pass_word;
      k0_reg        <= s_pass_k0;
      tag_reg       <= s_pass_tag;
      first_reg     <= s_pass_first;
      last_reg      <= s_pass_last;
      main_reg      <= s_pass_main;
    end
  end

  // code taps, one half-chip shifted in per clock from the load on
  always @(posedge clk) begin
    if (take) begin
      half_reg <= s_pass_k0;
    end else if (active_reg) begin
      half_reg <= (half_reg == HALF_LAST) ? {PHASE_W{1'b0}} : half_reg + {{(PHASE_W - 1) {1'b0}}, 1'b1};
      tap_reg <= {code_bit, tap_reg[TAPS-1:1]};
    end
  end

  assign code_chip = half_reg[PHASE_W-1:1];

  // capture reads, one word per eight samples
  reg [AW-1:0] rd_addr_reg;
  reg rd_back_reg;
  reg [`MW_ACQ_CAPT_WORD_W-1:0] word_reg;

  wire                     read_now = active_reg && (t_reg >= T_READ_FIRST) && (t_reg <= T_READ_LAST) &&
      (t_reg[2:0] == T_READ_FIRST[2:0]);

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_back_reg <= 1'b0;
    end else begin
      rd_back_reg <= read_now && !abort;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      rd_addr_reg <= {AW{1'b0}};
    end else if (read_now) begin
      rd_addr_reg <= rd_addr_reg + {{(AW - 1) {1'b0}}, 1'b1};
    end
    if (rd_back_reg) begin
      word_reg <= ram_rdata;
    end
  end

  assign ram_rd   = read_now;
  assign ram_addr = rd_addr_reg;

  // sample feed and wipe phase
  reg  [     31:0] psi_reg;
  reg  [      2:0] byte_reg;
  reg              a_valid_reg;
  reg  [SMP_W-1:0] a_i_reg;
  reg  [SMP_W-1:0] a_q_reg;
  reg  [SMP_W-1:0] a_cos_reg;
  reg  [SMP_W-1:0] a_sin_reg;
  wire [SMP_W-1:0] table_cos;
  wire [SMP_W-1:0] table_sin;

  wire             feed = active_reg && (t_reg >= T_FEED_FIRST) && (t_reg <= T_FEED_LAST);
  wire [      7:0] feed_byte = word_reg[8*byte_reg+:8];

  mw_acq_rotation u_rotation (
      .index    (psi_reg[31:28]),
      .cos_value(table_cos),
      .sin_value(table_sin)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      a_valid_reg <= 1'b0;
    end else begin
      a_valid_reg <= feed && !abort;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      psi_reg  <= 32'd0;
      byte_reg <= 3'd0;
    end else if (feed) begin
      psi_reg  <= psi_reg + wipe_word_reg;
      byte_reg <= byte_reg + 3'd1;
    end
    if (feed) begin
      a_i_reg   <= feed_byte[SMP_W-1:0];
      a_q_reg   <= feed_byte[2*SMP_W-1:SMP_W];
      a_cos_reg <= table_cos;
      a_sin_reg <= table_sin;
    end
  end

  // wipe
  wire signed [PROD_W-1:0] i_cos = $signed(a_i_reg) * $signed(a_cos_reg);
  wire signed [PROD_W-1:0] q_sin = $signed(a_q_reg) * $signed(a_sin_reg);
  wire signed [PROD_W-1:0] q_cos = $signed(a_q_reg) * $signed(a_cos_reg);
  wire signed [PROD_W-1:0] i_sin = $signed(a_i_reg) * $signed(a_sin_reg);
  wire signed [PROD_W-1:0] wipe_i = i_cos + q_sin;
  wire signed [PROD_W-1:0] wipe_q = q_cos - i_sin;
  wire signed [PROD_W-1:0] wipe_i_neg = -wipe_i;
  wire signed [PROD_W-1:0] wipe_q_neg = -wipe_q;

  reg                      b_valid_reg;
  reg         [WIPE_W-1:0] b_i_reg;
  reg         [WIPE_W-1:0] b_q_reg;
  reg         [WIPE_W-1:0] b_i_neg_reg;
  reg         [WIPE_W-1:0] b_q_neg_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg <= 1'b0;
    end else begin
      b_valid_reg <= a_valid_reg && !abort;
    end
  end

  // an idle clock adds zero, so the correlators need no enable
  always @(posedge clk) begin
    if (a_valid_reg) begin
      b_i_reg     <= wipe_i[WIPE_W-1:0];
      b_q_reg     <= wipe_q[WIPE_W-1:0];
      b_i_neg_reg <= wipe_i_neg[WIPE_W-1:0];
      b_q_neg_reg <= wipe_q_neg[WIPE_W-1:0];
    end else begin
      b_i_reg     <= {WIPE_W{1'b0}};
      b_q_reg     <= {WIPE_W{1'b0}};
      b_i_neg_reg <= {WIPE_W{1'b0}};
      b_q_neg_reg <= {WIPE_W{1'b0}};
    end
  end

  // millisecond position of the sample being summed
  reg  [PHASE_W-1:0] pos_reg;
  reg  [   MS_W-1:0] ms_reg;
  reg                dump_valid_reg;
  reg                dump_ms_first_reg;
  reg                dump_ms_last_reg;
  reg  [PHASE_W-1:0] dump_k0_reg;
  reg  [  BIN_W-1:0] dump_tag_reg;
  reg                dump_first_reg;
  reg                dump_last_reg;
  reg                dump_main_reg;

  wire               ms_end = b_valid_reg && (pos_reg == POS_LAST);
  wire               restart = b_valid_reg && (pos_reg == {PHASE_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      pos_reg        <= {PHASE_W{1'b0}};
      ms_reg         <= {MS_W{1'b0}};
      dump_valid_reg <= 1'b0;
    end else begin
      dump_valid_reg <= ms_end && !abort;
      if (abort || take) begin
        pos_reg <= {PHASE_W{1'b0}};
        ms_reg  <= {MS_W{1'b0}};
      end else if (ms_end) begin
        pos_reg <= {PHASE_W{1'b0}};
        ms_reg  <= ms_reg + {{(MS_W - 1) {1'b0}}, 1'b1};
      end else if (b_valid_reg) begin
        pos_reg <= pos_reg + {{(PHASE_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  always @(posedge clk) begin
    if (ms_end) begin
      dump_ms_first_reg <= ms_reg == {MS_W{1'b0}};
      dump_ms_last_reg  <= ms_reg == MS_LAST;
    end
    // the previous pass may still dump in clock 0 of this one
    if (active_reg && (t_reg == {T_W{1'b0}})) begin
      dump_k0_reg    <= k0_reg;
      dump_tag_reg   <= tag_reg;
      dump_first_reg <= first_reg;
      dump_last_reg  <= last_reg;
      dump_main_reg  <= main_reg;
    end
  end

  // correlators
  genvar j;
  generate
    for (j = 0; j < TAPS; j = j + 1) begin : g_corr
      reg  [ ACC_W-1:0] acc_a_reg;
      reg  [ ACC_W-1:0] acc_b_reg;
      wire [WIPE_W-1:0] add_a = tap_reg[j] ? b_i_neg_reg : b_i_reg;
      wire [WIPE_W-1:0] add_b = tap_reg[j] ? b_q_neg_reg : b_q_reg;
      wire [ ACC_W-1:0] base_a = restart ? {ACC_W{1'b0}} : acc_a_reg;
      wire [ ACC_W-1:0] base_b = restart ? {ACC_W{1'b0}} : acc_b_reg;

      always @(posedge clk) begin
        acc_a_reg <= base_a + {{(ACC_W - WIPE_W) {add_a[WIPE_W-1]}}, add_a};
        acc_b_reg <= base_b + {{(ACC_W - WIPE_W) {add_b[WIPE_W-1]}}, add_b};
      end

      assign dump_sums[2*ACC_W*j+:ACC_W]       = acc_a_reg;
      assign dump_sums[2*ACC_W*j+ACC_W+:ACC_W] = acc_b_reg;
    end
  endgenerate

  assign dump_valid    = dump_valid_reg;
  assign dump_ms_first = dump_ms_first_reg;
  assign dump_ms_last  = dump_ms_last_reg;
  assign dump_k0       = dump_k0_reg;
  assign dump_tag      = dump_tag_reg;
  assign dump_first    = dump_first_reg;
  assign dump_last     = dump_last_reg;
  assign dump_main     = dump_main_reg;
  assign busy          = active_reg || a_valid_reg || b_valid_reg || dump_valid_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_wipe = ^{wipe_i[PROD_W-1], wipe_q[PROD_W-1], wipe_i_neg[PROD_W-1], wipe_q_neg[PROD_W-1],
      half_reg[0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
