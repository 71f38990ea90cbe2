`include "mw_defs.vh"

module mw_track_bank (
    input wire clk,
    input wire rst_n,

    input wire                  smp_valid,
    input wire [           1:0] smp_data,
    input wire [`MW_TICK_W-1:0] tick,
    input wire                  epoch_stb,
    input wire                  tstep_stb,
    input wire [`MW_STEP_W-1:0] tstep_ticks,

    input wire [`MW_NCH-1:0] ch_enable,

    input wire                  s_start_valid,
    input wire [  `MW_CH_W-1:0] s_start_ch,
    input wire [ `MW_NCO_W-1:0] s_start_carr,
    input wire [ `MW_NCO_W-1:0] s_start_code,
    input wire [`MW_CHIP_W-1:0] s_start_chip,
    input wire [ `MW_NCO_W-1:0] s_start_frac,
    input wire [`MW_TICK_W-1:0] s_start_tx_tick,
    input wire [`MW_TICK_W-1:0] s_start_tick,

    input  wire                  s_ho_valid,
    input  wire [  `MW_CH_W-1:0] s_ho_ch,
    input  wire [ `MW_NCO_W-1:0] s_ho_carr,
    input  wire [ `MW_NCO_W-1:0] s_ho_code,
    input  wire [`MW_CHIP_W-1:0] s_ho_chip,
    input  wire [ `MW_NCO_W-1:0] s_ho_frac,
    input  wire [`MW_TICK_W-1:0] s_ho_tx_tick,
    input  wire [`MW_TICK_W-1:0] s_ho_tick,
    output wire [   `MW_NCH-1:0] ho_drop_evt,

    input  wire                  s_txc_valid,
    input  wire [  `MW_CH_W-1:0] s_txc_ch,
    input  wire [ `MW_GEN_W-1:0] s_txc_gen,
    input  wire [`MW_STEP_W-1:0] s_txc_ticks,
    output wire [   `MW_NCH-1:0] txc_refuse_evt,

    input wire                     aid_valid,
    input wire [    `MW_NCO_W-1:0] carr_aid,
    input wire [    `MW_NCO_W-1:0] code_aid,
    input wire [`MW_AID_REM_W-1:0] code_aid_rem,

    input  wire                   s_code_wr,
    input  wire                   s_code_rd,
    input  wire [`MW_CODE_AW-1:0] s_code_addr,
    input  wire [           31:0] s_code_wdata,
    output wire                   s_code_rvalid,
    output wire [           31:0] s_code_rdata,

    input  wire                   s_acq_rd,
    input  wire [`MW_CODE_AW-1:0] s_acq_addr,
    output wire                   s_acq_rvalid,
    output wire [           31:0] s_acq_rdata,

    output wire [   `MW_NCH-1:0] dump_pending,
    input  wire [  `MW_CH_W-1:0] s_dump_sel,
    input  wire                  s_dump_ack,
    output wire [ `MW_ACC_W-1:0] s_dump_ie,
    output wire [ `MW_ACC_W-1:0] s_dump_qe,
    output wire [ `MW_ACC_W-1:0] s_dump_ip,
    output wire [ `MW_ACC_W-1:0] s_dump_qp,
    output wire [ `MW_ACC_W-1:0] s_dump_il,
    output wire [ `MW_ACC_W-1:0] s_dump_ql,
    output wire [`MW_TICK_W-1:0] s_dump_tx_tick,
    output wire [ `MW_GEN_W-1:0] s_dump_gen,
    output wire                  s_dump_first,
    output wire [ `MW_NCO_W-1:0] s_dump_init_carr,
    output wire [ `MW_NCO_W-1:0] s_dump_init_code,

    input wire                 s_upd_valid,
    input wire [ `MW_CH_W-1:0] s_upd_ch,
    input wire [`MW_GEN_W-1:0] s_upd_gen,
    input wire [`MW_NCO_W-1:0] s_upd_carr,
    input wire [`MW_NCO_W-1:0] s_upd_code,

    output wire                      latch_done,
    output wire [    `MW_TICK_W-1:0] meas_tick,
    input  wire [      `MW_CH_W-1:0] s_meas_sel,
    output wire                      s_meas_valid,
    output wire [     `MW_GEN_W-1:0] s_meas_gen,
    output wire [    `MW_CHIP_W-1:0] s_meas_chip,
    output wire [     `MW_NCO_W-1:0] s_meas_frac,
    output wire [    `MW_TICK_W-1:0] s_meas_tx_tick,
    output wire [`MW_CARR_CYC_W-1:0] s_meas_carr_cyc,
    output wire [     `MW_NCO_W-1:0] s_meas_carr_phase,
    output wire                      s_meas_txc,

    output wire [          `MW_NCH-1:0] ch_running,
    output wire [          `MW_NCH-1:0] ch_lagged,
    output wire [`MW_NCH*`MW_GEN_W-1:0] ch_gen,
    output wire [          `MW_NCH-1:0] start_err_evt,
    output wire [          `MW_NCH-1:0] deadline_evt,
    output wire [          `MW_NCH-1:0] overrun_evt
);

  localparam NCH = `MW_NCH;
  localparam NREQ = NCH + 2;
  localparam REQ_HOST = NCH;
  localparam REQ_ACQ = NCH + 1;
  localparam TICK_W = `MW_TICK_W;
  localparam NCO_W = `MW_NCO_W;
  localparam ACC_W = `MW_ACC_W;
  localparam GEN_W = `MW_GEN_W;
  localparam CHIP_W = `MW_CHIP_W;
  localparam WORD_AW = CHIP_W - 5;
  localparam CMP_W = 16;
  localparam STEP_W = `MW_STEP_W;
  localparam SHIFT_LO_W = TICK_W / 2;
  localparam START_W = 3 * NCO_W + CHIP_W + 2 * TICK_W;
  localparam [`MW_AID_REM_W:0] AID_DIV = `MW_AID_DIV;
  localparam integer SEED_BASE = 32'h4d57_0000;
  localparam integer SEED_STEP = 32'h0000_1111;
  localparam GAP_W = 3;
  localparam [GAP_W-1:0] GAP_SLOT = 5;
  localparam [GAP_W-1:0] GAP_ONE = 1;

  // samples less than two clocks apart are not used
  reg sample_used_d_reg;
  wire sample_used = smp_valid && !sample_used_d_reg;

  // Clocks since the last used sample, zero until the first one and
  // saturating at seven. A sample at any spacing other than five, an ignored
  // one included, leaves the channels off the slots of the cadence.
  reg [GAP_W-1:0] since_used_reg;
  wire sample_missed = smp_valid && (since_used_reg != {GAP_W{1'b0}}) &&
      (since_used_reg != GAP_SLOT);

  always @(posedge clk) begin
    if (!rst_n) begin
      since_used_reg <= {GAP_W{1'b0}};
    end else if (sample_used) begin
      since_used_reg <= GAP_ONE;
    end else if ((since_used_reg != {GAP_W{1'b0}}) && (since_used_reg != {GAP_W{1'b1}})) begin
      since_used_reg <= since_used_reg + GAP_ONE;
    end
  end

  // aid registers and the code aid remainder accumulator, whose carry is
  // registered ahead for the next sample
  reg [NCO_W-1:0] carr_aid_reg;
  reg [NCO_W-1:0] code_aid_reg;
  reg [`MW_AID_REM_W-1:0] aid_rem_reg;
  reg [`MW_AID_REM_W-1:0] rem_acc_reg;
  reg rem_carry_reg;

  wire [`MW_AID_REM_W:0] rem_sum = {1'b0, rem_acc_reg} + {1'b0, aid_rem_reg};
  wire rem_carry = rem_sum >= AID_DIV;
  wire [`MW_AID_REM_W-1:0] rem_left = rem_carry ? rem_sum[`MW_AID_REM_W-1:0] - AID_DIV[`MW_AID_REM_W-1:0] :
      rem_sum[`MW_AID_REM_W-1:0];
  wire [`MW_AID_REM_W-1:0] rem_acc_next = sample_used ? rem_left : rem_acc_reg;
  wire [`MW_AID_REM_W-1:0] aid_rem_next = aid_valid ? code_aid_rem : aid_rem_reg;
  wire [`MW_AID_REM_W:0] rem_sum_next = {1'b0, rem_acc_next} + {1'b0, aid_rem_next};

  always @(posedge clk) begin
    if (!rst_n) begin
      sample_used_d_reg <= 1'b0;
      carr_aid_reg <= {NCO_W{1'b0}};
      code_aid_reg <= {NCO_W{1'b0}};
      aid_rem_reg <= {`MW_AID_REM_W{1'b0}};
      rem_acc_reg <= {`MW_AID_REM_W{1'b0}};
      rem_carry_reg <= 1'b0;
    end else begin
      sample_used_d_reg <= sample_used;
      if (aid_valid) begin
        carr_aid_reg <= carr_aid;
        code_aid_reg <= code_aid;
      end
      aid_rem_reg   <= aid_rem_next;
      rem_acc_reg   <= rem_acc_next;
      rem_carry_reg <= rem_sum_next >= AID_DIV;
    end
  end

  // tick history for the start comparisons
  reg [TICK_W-1:0] tick_d1_reg;
  reg [TICK_W-1:CMP_W] tick_hi_d2_reg;
  always @(posedge clk) begin
    tick_d1_reg <= tick;
    tick_hi_d2_reg <= tick_d1_reg[TICK_W-1:CMP_W];
  end

  // time step, delayed to meet the tick history of the start comparison
  reg step_d1_reg;
  reg step_d2_reg;
  reg [STEP_W-1:0] step_ticks_d1_reg;
  reg [STEP_W-1:SHIFT_LO_W] step_ticks_d2_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      step_d1_reg <= 1'b0;
      step_d2_reg <= 1'b0;
    end else begin
      step_d1_reg <= tstep_stb;
      step_d2_reg <= step_d1_reg;
    end
  end

  always @(posedge clk) begin
    step_ticks_d1_reg <= tstep_ticks;
    step_ticks_d2_reg <= step_ticks_d1_reg[STEP_W-1:SHIFT_LO_W];
  end

  wire [TICK_W-1:0] step_shift_d1 = step_d1_reg ?
      {{(TICK_W - STEP_W) {step_ticks_d1_reg[STEP_W-1]}}, step_ticks_d1_reg} : {TICK_W{1'b0}};
  wire [TICK_W-1:SHIFT_LO_W] step_shift_hi_d2 = {
    {(TICK_W - STEP_W) {step_ticks_d2_reg[STEP_W-1]}}, step_ticks_d2_reg
  };

  // start records: registered, then the parts of the lead, then the decision
  reg host_v1_reg;
  reg [`MW_CH_W-1:0] host_ch1_reg;
  reg [START_W-1:0] host_rec1_reg;
  reg host_v2_reg;
  reg [`MW_CH_W-1:0] host_ch2_reg;
  reg [START_W-1:0] host_rec2_reg;
  reg ho_v1_reg;
  reg [`MW_CH_W-1:0] ho_ch1_reg;
  reg [START_W-1:0] ho_rec1_reg;
  reg ho_v2_reg;
  reg [`MW_CH_W-1:0] ho_ch2_reg;
  reg [START_W-1:0] ho_rec2_reg;
  reg host_collide1_reg;
  reg host_collide2_reg;

  wire [START_W-1:0] host_rec = {
    s_start_carr, s_start_code, s_start_chip, s_start_frac, s_start_tx_tick, s_start_tick
  };
  wire [START_W-1:0] ho_rec = {s_ho_carr, s_ho_code, s_ho_chip, s_ho_frac, s_ho_tx_tick, s_ho_tick};
  always @(posedge clk) begin
    if (!rst_n) begin
      host_v1_reg <= 1'b0;
      host_v2_reg <= 1'b0;
      ho_v1_reg   <= 1'b0;
      ho_v2_reg   <= 1'b0;
    end else begin
      host_v1_reg <= s_start_valid;
      host_v2_reg <= host_v1_reg;
      ho_v1_reg   <= s_ho_valid;
      ho_v2_reg   <= ho_v1_reg;
    end
  end

  always @(posedge clk) begin
    host_ch1_reg <= s_start_ch;
    host_rec1_reg <= host_rec;
    host_ch2_reg <= host_ch1_reg;
    host_rec2_reg <= {host_rec1_reg[START_W-1:TICK_W], host_rec1_reg[TICK_W-1:0] + step_shift_d1};
    ho_ch1_reg <= s_ho_ch;
    ho_rec1_reg <= ho_rec;
    ho_ch2_reg <= ho_ch1_reg;
    ho_rec2_reg <= {ho_rec1_reg[START_W-1:TICK_W], ho_rec1_reg[TICK_W-1:0] + step_shift_d1};
    host_collide1_reg <= s_start_valid && s_ho_valid && (s_start_ch == s_ho_ch);
    host_collide2_reg <= host_collide1_reg;
  end

  wire host_ok;
  wire ho_ok;

  mw_track_lead u_host_lead (
      .clk       (clk),
      .start_tick(host_rec1_reg[TICK_W-1:0]),
      .now       (tick_d1_reg),
      .ok        (host_ok)
  );

  mw_track_lead u_ho_lead (
      .clk       (clk),
      .start_tick(ho_rec1_reg[TICK_W-1:0]),
      .now       (tick_d1_reg),
      .ok        (ho_ok)
  );

  wire [NCH-1:0] waiting_host;
  wire [NCH-1:0] host_hit;
  wire [NCH-1:0] ho_hit;
  wire [NCH-1:0] ho_drop_hit;
  wire [NCH-1:0] ho_replaced;
  wire [NCH-1:0] load_host;
  wire [NCH-1:0] load_ho;
  wire [NCH-1:0] start_err;

  genvar c;
  generate
    for (c = 0; c < NCH; c = c + 1) begin : g_start
      assign host_hit[c] = host_v2_reg && (host_ch2_reg == c) && ch_enable[c];
      assign ho_hit[c] = ho_v2_reg && (ho_ch2_reg == c) && ch_enable[c];
      assign ho_drop_hit[c] = ho_hit[c] && (host_collide2_reg || waiting_host[c]);
      assign load_host[c] = host_hit[c] && host_ok;
      assign load_ho[c] = ho_hit[c] && !ho_drop_hit[c] && ho_ok;
      assign start_err[c] = (host_hit[c] && !host_ok) || (ho_hit[c] && !ho_drop_hit[c] && !ho_ok);
    end
  endgenerate

  // a taken handover waits for its start tick until the channel runs or is
  // disabled; a host record that replaces it drops it
  reg [NCH-1:0] ho_waiting_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      ho_waiting_reg <= {NCH{1'b0}};
    end else begin
      ho_waiting_reg <= load_ho | (ho_waiting_reg & ch_enable & ~load_host & ~ch_running);
    end
  end

  assign ho_replaced = load_host & ho_waiting_reg & ~ch_running;

  reg  [NCH-1:0] start_err_reg;
  reg  [NCH-1:0] ho_drop_reg;
  reg  [NCH-1:0] txc_refuse_reg;
  wire [NCH-1:0] txc_refuse;
  always @(posedge clk) begin
    if (!rst_n) begin
      start_err_reg  <= {NCH{1'b0}};
      ho_drop_reg    <= {NCH{1'b0}};
      txc_refuse_reg <= {NCH{1'b0}};
    end else begin
      start_err_reg  <= start_err;
      ho_drop_reg    <= ho_drop_hit | ho_replaced;
      txc_refuse_reg <= txc_refuse;
    end
  end

  // code ram read port
  wire [NREQ-1:0] rd_req;
  wire [NREQ-1:0] rd_gnt;
  wire [NCH*WORD_AW-1:0] ch_code_addr;
  wire [31:0] ram_rd_data;
  wire [31:0] code_rd_data;

  reg host_req_reg;
  reg [`MW_CODE_AW-1:0] host_addr_reg;
  reg acq_req_reg;
  reg [`MW_CODE_AW-1:0] acq_addr_reg;
  reg [NREQ-1:0] gnt1_reg;

  wire host_out = host_req_reg || gnt1_reg[REQ_HOST];
  wire acq_out = acq_req_reg || gnt1_reg[REQ_ACQ];
  wire host_take = s_code_rd && !host_out;
  wire acq_take = s_acq_rd && !acq_out;

  always @(posedge clk) begin
    if (!rst_n) begin
      host_req_reg <= 1'b0;
      acq_req_reg  <= 1'b0;
    end else begin
      host_req_reg <= (host_req_reg && !rd_gnt[REQ_HOST]) || host_take;
      acq_req_reg  <= (acq_req_reg && !rd_gnt[REQ_ACQ]) || acq_take;
    end
  end

  always @(posedge clk) begin
    if (host_take) begin
      host_addr_reg <= s_code_addr;
    end
    if (acq_take) begin
      acq_addr_reg <= s_acq_addr;
    end
  end

  assign rd_req[REQ_HOST] = host_req_reg;
  assign rd_req[REQ_ACQ]  = acq_req_reg;

  mw_track_arbiter #(
      .N    (NREQ),
      .PTR_W(4)
  ) u_arbiter (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (rd_req),
      .gnt  (rd_gnt)
  );

  reg [`MW_CODE_AW-1:0] rd_addr;
  integer r;
  always @(*) begin
    rd_addr = {`MW_CODE_AW{1'b0}};
    for (r = 0; r < NCH; r = r + 1) begin
      if (rd_gnt[r]) begin
        rd_addr = {r[3:0], ch_code_addr[r*WORD_AW+:WORD_AW]};
      end
    end
    if (rd_gnt[REQ_HOST]) begin
      rd_addr = host_addr_reg;
    end
    if (rd_gnt[REQ_ACQ]) begin
      rd_addr = acq_addr_reg;
    end
  end

  // a word not written since reset reads as zero without a ram access, so no
  // ram word is read before it is written. Writes in reset are refused.
  reg [`MW_CODE_WORDS-1:0] code_written_reg;
  reg written1_reg;
  reg host_written_reg;
  reg acq_written_reg;
  wire [NREQ-1:0] req_written;
  wire host_written_now = (s_code_addr < `MW_CODE_WORDS) && code_written_reg[s_code_addr];
  wire acq_written_now = (s_acq_addr < `MW_CODE_WORDS) && code_written_reg[s_acq_addr];
  assign req_written[REQ_HOST] = host_written_reg;
  assign req_written[REQ_ACQ]  = acq_written_reg;
  wire rd_written = |(rd_gnt & req_written);

  always @(posedge clk) begin
    if (host_take) begin
      host_written_reg <= host_written_now;
    end
    if (acq_take) begin
      acq_written_reg <= acq_written_now;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      code_written_reg <= {`MW_CODE_WORDS{1'b0}};
      written1_reg <= 1'b0;
      gnt1_reg <= {NREQ{1'b0}};
    end else begin
      written1_reg <= rd_written;
      gnt1_reg <= rd_gnt;
      if (s_code_wr && (s_code_addr < `MW_CODE_WORDS)) begin
        code_written_reg[s_code_addr] <= 1'b1;
      end
    end
  end

  assign code_rd_data = written1_reg ? ram_rd_data : 32'd0;

  mw_ram_2p #(
      .DEPTH     (`MW_CODE_DEPTH),
      .WIDTH     (32),
      .ADDR_WIDTH(`MW_CODE_AW)
  ) u_code_ram (
      .clk    (clk),
      .wr_en  (s_code_wr && rst_n),
      .wr_addr(s_code_addr),
      .wr_data(s_code_wdata),
      .rd_en  (rd_written),
      .rd_addr(rd_addr),
      .rd_data(ram_rd_data)
  );

  assign s_code_rvalid = gnt1_reg[REQ_HOST];
  assign s_code_rdata  = code_rd_data;
  assign s_acq_rvalid  = gnt1_reg[REQ_ACQ];
  assign s_acq_rdata   = code_rd_data;

  // channels
  wire [NCH-1:0] dump_ack;
  wire [NCH*ACC_W-1:0] ch_dump_ie;
  wire [NCH*ACC_W-1:0] ch_dump_qe;
  wire [NCH*ACC_W-1:0] ch_dump_ip;
  wire [NCH*ACC_W-1:0] ch_dump_qp;
  wire [NCH*ACC_W-1:0] ch_dump_il;
  wire [NCH*ACC_W-1:0] ch_dump_ql;
  wire [NCH*TICK_W-1:0] ch_dump_tx_tick;
  wire [NCH*GEN_W-1:0] ch_dump_gen;
  wire [NCH-1:0] ch_dump_first;
  wire [NCH*NCO_W-1:0] ch_init_carr;
  wire [NCH*NCO_W-1:0] ch_init_code;
  wire [NCH-1:0] ch_meas_valid;
  wire [NCH*GEN_W-1:0] ch_meas_gen;
  wire [NCH*CHIP_W-1:0] ch_meas_chip;
  wire [NCH*NCO_W-1:0] ch_meas_frac;
  wire [NCH*TICK_W-1:0] ch_meas_tx_tick;
  wire [NCH*`MW_CARR_CYC_W-1:0] ch_meas_carr_cyc;
  wire [NCH*NCO_W-1:0] ch_meas_carr_phase;
  wire [NCH-1:0] ch_meas_txc;
  wire [NCH*GEN_W-1:0] gen;

  generate
    for (c = 0; c < NCH; c = c + 1) begin : g_channel
      wire [GEN_W-1:0] channel_gen = gen[c*GEN_W+:GEN_W];
      wire upd_we = s_upd_valid && (s_upd_ch == c) && (s_upd_gen == channel_gen);
      wire txc_we = s_txc_valid && (s_txc_ch == c) && (s_txc_gen == channel_gen);
      assign txc_refuse[c] = s_txc_valid && (s_txc_ch == c) && (s_txc_gen != channel_gen);
      wire [START_W-1:0] start_rec = load_host[c] ? host_rec2_reg : ho_rec2_reg;
      localparam integer CH_VALUE = c;
      localparam [`MW_CH_W-1:0] CH_INDEX = CH_VALUE[`MW_CH_W-1:0];
      localparam integer SEED_VALUE = SEED_BASE + SEED_STEP * (c + 1);
      localparam [30:0] SEED = SEED_VALUE[30:0];

      mw_track_channel #(
          .SEED      (SEED),
          .SHIFT_LO_W(SHIFT_LO_W)
      ) u_channel (
          .clk            (clk),
          .rst_n          (rst_n),
          .smp_valid      (sample_used),
          .smp_missed     (sample_missed),
          .smp_data       (smp_data),
          .tick_lo_d1     (tick_d1_reg[CMP_W-1:0]),
          .tick_hi_d2     (tick_hi_d2_reg),
          .epoch_stb      (epoch_stb),
          .enable         (ch_enable[c]),
          .carr_aid       (carr_aid_reg),
          .code_aid       (code_aid_reg),
          .code_carry     (rem_carry_reg),
          .start_load     (load_host[c] || load_ho[c]),
          .start_host     (load_host[c]),
          .start_carr     (start_rec[START_W-1-:NCO_W]),
          .start_code     (start_rec[START_W-1-NCO_W-:NCO_W]),
          .start_chip     (start_rec[START_W-1-2*NCO_W-:CHIP_W]),
          .start_frac     (start_rec[2*TICK_W+NCO_W-1-:NCO_W]),
          .start_tx_tick  (start_rec[2*TICK_W-1-:TICK_W]),
          .start_tick     (start_rec[TICK_W-1:0]),
          .shift_valid    (step_d2_reg),
          .shift_lo_next  (step_ticks_d1_reg[SHIFT_LO_W-1:0]),
          .shift_hi       (step_shift_hi_d2),
          .upd_we         (upd_we),
          .upd_carr       (s_upd_carr),
          .upd_code       (s_upd_code),
          .txc_we         (txc_we),
          .txc_ticks      (s_txc_ticks),
          .m_code_req     (rd_req[c]),
          .m_code_addr    (ch_code_addr[c*WORD_AW+:WORD_AW]),
          .m_code_gnt     (rd_gnt[c]),
          .code_rdata     (code_rd_data),
          .dump_ack       (dump_ack[c]),
          .dump_pending   (dump_pending[c]),
          .dump_ie        (ch_dump_ie[c*ACC_W+:ACC_W]),
          .dump_qe        (ch_dump_qe[c*ACC_W+:ACC_W]),
          .dump_ip        (ch_dump_ip[c*ACC_W+:ACC_W]),
          .dump_qp        (ch_dump_qp[c*ACC_W+:ACC_W]),
          .dump_il        (ch_dump_il[c*ACC_W+:ACC_W]),
          .dump_ql        (ch_dump_ql[c*ACC_W+:ACC_W]),
          .dump_tx_tick   (ch_dump_tx_tick[c*TICK_W+:TICK_W]),
          .dump_gen       (ch_dump_gen[c*GEN_W+:GEN_W]),
          .dump_first     (ch_dump_first[c]),
          .init_carr      (ch_init_carr[c*NCO_W+:NCO_W]),
          .init_code      (ch_init_code[c*NCO_W+:NCO_W]),
          .meas_valid     (ch_meas_valid[c]),
          .meas_gen       (ch_meas_gen[c*GEN_W+:GEN_W]),
          .meas_chip      (ch_meas_chip[c*CHIP_W+:CHIP_W]),
          .meas_frac      (ch_meas_frac[c*NCO_W+:NCO_W]),
          .meas_tx_tick   (ch_meas_tx_tick[c*TICK_W+:TICK_W]),
          .meas_carr_cyc  (ch_meas_carr_cyc[c*`MW_CARR_CYC_W+:`MW_CARR_CYC_W]),
          .meas_carr_phase(ch_meas_carr_phase[c*NCO_W+:NCO_W]),
          .meas_txc       (ch_meas_txc[c]),
          .running        (ch_running[c]),
          .lagged         (ch_lagged[c]),
          .waiting_host   (waiting_host[c]),
          .gen            (gen[c*GEN_W+:GEN_W]),
          .deadline_evt   (deadline_evt[c]),
          .overrun_evt    (overrun_evt[c])
      );

      assign dump_ack[c] = s_dump_ack && (s_dump_sel == c);
      assign req_written[c] = code_written_reg[{CH_INDEX, ch_code_addr[c*WORD_AW+:WORD_AW]}];
    end
  endgenerate

  // dump read mux
  localparam DUMP_W = 6 * ACC_W + TICK_W + GEN_W + 1 + 2 * NCO_W;
  localparam MEAS_W = 1 + GEN_W + CHIP_W + NCO_W + TICK_W + `MW_CARR_CYC_W + NCO_W + 1;

  wire [NCH*DUMP_W-1:0] ch_dump_rec;
  wire [NCH*MEAS_W-1:0] ch_meas_rec;

  generate
    for (c = 0; c < NCH; c = c + 1) begin : g_pack
      assign ch_dump_rec[c*DUMP_W+:DUMP_W] = {
        ch_dump_ie[c*ACC_W+:ACC_W],
        ch_dump_qe[c*ACC_W+:ACC_W],
        ch_dump_ip[c*ACC_W+:ACC_W],
        ch_dump_qp[c*ACC_W+:ACC_W],
        ch_dump_il[c*ACC_W+:ACC_W],
        ch_dump_ql[c*ACC_W+:ACC_W],
        ch_dump_tx_tick[c*TICK_W+:TICK_W],
        ch_dump_gen[c*GEN_W+:GEN_W],
        ch_dump_first[c],
        ch_init_carr[c*NCO_W+:NCO_W],
        ch_init_code[c*NCO_W+:NCO_W]
      };
      assign ch_meas_rec[c*MEAS_W+:MEAS_W] = {
        ch_meas_valid[c],
        ch_meas_gen[c*GEN_W+:GEN_W],
        ch_meas_chip[c*CHIP_W+:CHIP_W],
        ch_meas_frac[c*NCO_W+:NCO_W],
        ch_meas_tx_tick[c*TICK_W+:TICK_W],
        ch_meas_carr_cyc[c*`MW_CARR_CYC_W+:`MW_CARR_CYC_W],
        ch_meas_carr_phase[c*NCO_W+:NCO_W],
        ch_meas_txc[c]
      };
    end
  endgenerate

  // a select above channel 11 reads zeros
  reg [DUMP_W-1:0] dump_mux;
  reg [MEAS_W-1:0] meas_mux;
  integer m;
  always @(*) begin
    dump_mux = {DUMP_W{1'b0}};
    meas_mux = {MEAS_W{1'b0}};
    for (m = 0; m < NCH; m = m + 1) begin
      if (s_dump_sel == m[`MW_CH_W-1:0]) begin
        dump_mux = ch_dump_rec[m*DUMP_W+:DUMP_W];
      end
      if (s_meas_sel == m[`MW_CH_W-1:0]) begin
        meas_mux = ch_meas_rec[m*MEAS_W+:MEAS_W];
      end
    end
  end

  reg [DUMP_W-1:0] dump_rec_reg;
  reg [MEAS_W-1:0] meas_rec_reg;
  reg latch_done_reg;
  reg [TICK_W-1:0] meas_tick_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      dump_rec_reg   <= {DUMP_W{1'b0}};
      meas_rec_reg   <= {MEAS_W{1'b0}};
      latch_done_reg <= 1'b0;
      meas_tick_reg  <= {TICK_W{1'b0}};
    end else begin
      dump_rec_reg   <= dump_mux;
      meas_rec_reg   <= meas_mux;
      latch_done_reg <= epoch_stb;
      if (epoch_stb) begin
        meas_tick_reg <= tick;
      end
    end
  end

  // outputs
  assign ho_drop_evt = ho_drop_reg;
  assign start_err_evt = start_err_reg;
  assign txc_refuse_evt = txc_refuse_reg;
  assign ch_gen = gen;

  assign {s_dump_ie, s_dump_qe, s_dump_ip, s_dump_qp, s_dump_il, s_dump_ql, s_dump_tx_tick, s_dump_gen,
          s_dump_first, s_dump_init_carr, s_dump_init_code} = dump_rec_reg;

  assign latch_done = latch_done_reg;
  assign meas_tick = meas_tick_reg;
  assign {s_meas_valid, s_meas_gen, s_meas_chip, s_meas_frac, s_meas_tx_tick, s_meas_carr_cyc,
          s_meas_carr_phase, s_meas_txc} = meas_rec_reg;

endmodule
