  import "DPI-C" function void mw_bank_reset();
  import "DPI-C" function void mw_bank_code_write(
    input int address,
    input int data
  );
  import "DPI-C" function void mw_bank_enable(input int mask);
  import "DPI-C" function void mw_bank_update(
    input int ch,
    input int gen,
    input int carr,
    input int code
  );
  import "DPI-C" function void mw_bank_start(
    input int ch,
    input int carr,
    input int code,
    input int chip,
    input int frac,
    input longint tx,
    input longint start_tick,
    input int handover
  );
  import "DPI-C" function void mw_bank_ack(input int ch);
  import "DPI-C" function int mw_bank_clock(
    input int valid,
    input int data,
    input longint tick,
    input int epoch
  );
  import "DPI-C" function int mw_bank_run(
    input longint first_sample,
    input int max_samples,
    input longint first_tick
  );
  import "DPI-C" function int mw_bank_event_count();
  import "DPI-C" function void mw_bank_event(
    input int index,
    output int kind,
    output int ch,
    output longint v0,
    output longint v1,
    output longint v2,
    output longint v3,
    output longint v4,
    output longint v5,
    output longint v6,
    output longint v7
  );
  import "DPI-C" function void mw_bank_dump(
    input int ch,
    output longint gen,
    output longint first,
    output longint ie,
    output longint qe,
    output longint ip,
    output longint qp,
    output longint il,
    output longint ql,
    output longint tx,
    output longint init_carr,
    output longint init_code
  );
  import "DPI-C" function void mw_sig_clear();
  import "DPI-C" function void mw_sig_noise(
    input longint seed,
    input real sigma,
    input real threshold
  );
  import "DPI-C" function void mw_sig_error(
    input int index,
    input int ch,
    input longint n,
    output real carrier,
    output real code
  );
  import "DPI-C" function void mw_sig_config(
    input int  index,
    input int  prn,
    input real chip0,
    input real chip_rate,
    input real chip_accel,
    input real carrier0,
    input real carrier_freq,
    input real carrier_accel,
    input real cn0_dbhz
  );
  import "DPI-C" function int mw_ca_word(
    input int prn,
    input int word
  );
  import "DPI-C" function void mw_sig_data(
    input int index,
    input longint seed
  );

  logic clk = 0;
  always #5 clk = ~clk;

  // engine ports
  logic rst_n = 0;
  logic [NCH-1:0] dump_pending = 0;
  wire [`MW_CH_W-1:0] m_dump_sel;
  wire m_dump_ack;
  logic [`MW_ACC_W-1:0] m_dump_ie = 0;
  logic [`MW_ACC_W-1:0] m_dump_qe = 0;
  logic [`MW_ACC_W-1:0] m_dump_ip = 0;
  logic [`MW_ACC_W-1:0] m_dump_qp = 0;
  logic [`MW_ACC_W-1:0] m_dump_il = 0;
  logic [`MW_ACC_W-1:0] m_dump_ql = 0;
  logic [`MW_TICK_W-1:0] m_dump_tx_tick = 0;
  logic [`MW_GEN_W-1:0] m_dump_gen = 0;
  logic m_dump_first = 0;
  logic [`MW_NCO_W-1:0] m_dump_init_carr = 0;
  logic [`MW_NCO_W-1:0] m_dump_init_code = 0;
  wire m_upd_valid;
  wire [`MW_CH_W-1:0] m_upd_ch;
  wire [`MW_GEN_W-1:0] m_upd_gen;
  wire [`MW_NCO_W-1:0] m_upd_carr;
  wire [`MW_NCO_W-1:0] m_upd_code;
  logic [NCH*`MW_GEN_W-1:0] ch_gen = 0;
  logic [31:0] cfg[9];
  wire m_rec_valid;
  wire m_rec_first;
  wire [31:0] m_rec_data;
  wire [NCH-1:0] ch_lock;
  wire [NCH-1:0] ch_fll;
  wire [NCH-1:0] ch_bitsync;
  wire [NCH*`MW_CN0_W-1:0] ch_cn0;
  wire [NCH-1:0] lock_lost_evt;

  mw_loop_engine u_engine (
      .clk             (clk),
      .rst_n           (rst_n),
      .dump_pending    (dump_pending),
      .m_dump_sel      (m_dump_sel),
      .m_dump_ack      (m_dump_ack),
      .m_dump_ie       (m_dump_ie),
      .m_dump_qe       (m_dump_qe),
      .m_dump_ip       (m_dump_ip),
      .m_dump_qp       (m_dump_qp),
      .m_dump_il       (m_dump_il),
      .m_dump_ql       (m_dump_ql),
      .m_dump_tx_tick  (m_dump_tx_tick),
      .m_dump_gen      (m_dump_gen),
      .m_dump_first    (m_dump_first),
      .m_dump_init_carr(m_dump_init_carr),
      .m_dump_init_code(m_dump_init_code),
      .m_upd_valid     (m_upd_valid),
      .m_upd_ch        (m_upd_ch),
      .m_upd_gen       (m_upd_gen),
      .m_upd_carr      (m_upd_carr),
      .m_upd_code      (m_upd_code),
      .ch_gen          (ch_gen),
      .cfg_pll_k1      (cfg[0]),
      .cfg_pll_k2      (cfg[1]),
      .cfg_pll_k3      (cfg[2]),
      .cfg_fll_k1      (cfg[3]),
      .cfg_fll_k2      (cfg[4]),
      .cfg_dll_k       (cfg[5]),
      .cfg_lock        (cfg[6]),
      .cfg_cn0         (cfg[7]),
      .cfg_nav_raw     (cfg[8][NCH-1:0]),
      .m_rec_valid     (m_rec_valid),
      .m_rec_first     (m_rec_first),
      .m_rec_data      (m_rec_data),
      .ch_lock         (ch_lock),
      .ch_fll          (ch_fll),
      .ch_bitsync      (ch_bitsync),
      .ch_cn0          (ch_cn0),
      .lock_lost_evt   (lock_lost_evt)
  );

  // dump registers, shown through the registered mux
  logic [`MW_ACC_W-1:0] reg_sums[NCH][6];
  logic [`MW_TICK_W-1:0] reg_tx[NCH];
  logic [`MW_GEN_W-1:0] reg_gen[NCH];
  logic reg_first[NCH];
  logic [`MW_NCO_W-1:0] reg_init[NCH][2];

  always @(posedge clk) begin
    m_dump_ie <= reg_sums[m_dump_sel][0];
    m_dump_qe <= reg_sums[m_dump_sel][1];
    m_dump_ip <= reg_sums[m_dump_sel][2];
    m_dump_qp <= reg_sums[m_dump_sel][3];
    m_dump_il <= reg_sums[m_dump_sel][4];
    m_dump_ql <= reg_sums[m_dump_sel][5];
    m_dump_tx_tick <= reg_tx[m_dump_sel];
    m_dump_gen <= reg_gen[m_dump_sel];
    m_dump_first <= reg_first[m_dump_sel];
    m_dump_init_carr <= reg_init[m_dump_sel][0];
    m_dump_init_code <= reg_init[m_dump_sel][1];
    if (rst_n && m_dump_ack) dump_pending[m_dump_sel] <= 0;
  end

  // code NCO of a channel against its signal at a sample, in chips within half a code period
  function automatic real code_error_chips(int ch, longint samples);
    real carrier;
    real code;
    mw_sig_error(ch, ch, samples, carrier, code);
    return -code;
  endfunction

  // channel lines of a scenario file: signals, codes and starts, every channel on sample 0
  task automatic start_channels(input int fd, input string name, input int nch,
                                input longint unsigned tick0, output int used[NCH],
                                output real signal[NCH][7]);
    longint unsigned tick;
    int mask;
    int code;
    int ch[NCH];
    int prn[NCH];
    real s[NCH][7];
    logic [63:0] start[NCH][6];

    tick = tick0;
    mask = 0;
    for (int c = 0; c < NCH; c++) used[c] = 0;
    for (int k = 0; k < nch; k++) begin
      code = $fscanf(
          fd,
          " %d %d %f %f %f %f %f %f %f %h %h %h %h %h %h",
          ch[k],
          prn[k],
          s[k][0],
          s[k][1],
          s[k][2],
          s[k][3],
          s[k][4],
          s[k][5],
          s[k][6],
          start[k][0],
          start[k][1],
          start[k][2],
          start[k][3],
          start[k][4],
          start[k][5]
      );
      if (code != 15) $fatal(1, "%s: bad channel line %0d", name, k);
      mw_sig_config(ch[k], prn[k], s[k][0], s[k][1], s[k][2], s[k][3], s[k][4], s[k][5], s[k][6]);
      mw_sig_data(ch[k], start[k][5]);
      for (int w = 0; w < 32; w++) begin
        mw_bank_code_write(32 * ch[k] + w, mw_ca_word(prn[k], w));
        void'(mw_bank_clock(0, 0, tick, 0));
        tick++;
      end
      mask |= 1 << ch[k];
      used[ch[k]] = 1;
      signal[ch[k]] = s[k];
    end
    mw_bank_enable(mask);
    void'(mw_bank_clock(0, 0, tick, 0));
    tick++;
    for (int k = 0; k < nch; k++) begin
      mw_bank_start(ch[k], start[k][0], start[k][1], start[k][2], start[k][3], start[k][4],
                    tick0 + 1000, 0);
      void'(mw_bank_clock(0, 0, tick, 0));
      tick++;
      ch_gen[ch[k]*`MW_GEN_W+:`MW_GEN_W] = 1;
    end
    while (tick < tick0 + 1000) begin
      void'(mw_bank_clock(0, 0, tick, 0));
      tick++;
    end
  endtask

  // one dump into the engine's registers, then the wait for its update
  task automatic present_dump(input int ch, input longint d[11]);
    int waited;
    @(posedge clk);
    reg_gen[ch]   <= d[0];
    reg_first[ch] <= d[1];
    for (int i = 0; i < 6; i++) reg_sums[ch][i] <= d[2+i];
    reg_tx[ch] <= d[8];
    reg_init[ch][0] <= d[9];
    reg_init[ch][1] <= d[10];
    @(posedge clk);
    dump_pending[ch] <= 1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > SERVICE_LIMIT) $fatal(1, "watchdog: no update of channel %0d", ch);
    end while (!m_upd_valid);
  endtask

  import "DPI-C" function void mw_sig_filter(input real bandwidth_hz);

  // scenario and service state
  string out_dir;
  longint unsigned tick0;
  int nch;
  int dumps;
  int served[NCH];
  int used[NCH];
  longint seed;
  real sigma;
  real threshold;
  real bandwidth;
  longint sample;
  int pending_total;
  bit idle;

  int checks = 0;
  int errors = 0;
  longint cycle = 0;
  longint cycle_limit = 5_000_000;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > cycle_limit) $fatal(1, "watchdog: no end after %0d cycles", cycle_limit);
  end

  // first line and configuration words of a scenario file
  task automatic open_scenario(input string name, output int fd);
    int code;
    fd = $fopen({out_dir, "/", name}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/%s", out_dir, name);
    code = $fscanf(fd, "%h %d %d\n", tick0, nch, dumps);
    if (code != 3) $fatal(1, "%s: bad first line", name);
    for (int i = 0; i < 9; i++) begin
      code = $fscanf(fd, " %h", cfg[i]);
      if (code != 1) $fatal(1, "%s: bad configuration line", name);
    end
  endtask

  task automatic reset_models();
    mw_bank_reset();
    mw_sig_clear();
    mw_sig_noise(seed, sigma, threshold);
    mw_sig_filter(bandwidth);
    for (int c = 0; c < NCH; c++) served[c] = 0;
  endtask

  // engine out of reset, then the first access in its first clock
  task automatic release_reset();
    repeat (5) @(posedge clk);
    rst_n <= 1;
  endtask

  task automatic run_bank();
    sample += mw_bank_run(sample, 100000, tick0 + 1000 + 5 * sample);
    pending_total = mw_bank_event_count();
    idle = 0;
  endtask

  function automatic bit dump_event(input int e, output int ch);
    int kind;
    longint v[8];
    mw_bank_event(e, kind, ch, v[0], v[1], v[2], v[3], v[4], v[5], v[6], v[7]);
    return kind == 0;
  endfunction

  task automatic take_dump(input int ch, output longint d[11]);
    mw_bank_dump(ch, d[0], d[1], d[2], d[3], d[4], d[5], d[6], d[7], d[8], d[9], d[10]);
    mw_bank_ack(ch);
  endtask

  task automatic idle_clock();
    void'(mw_bank_clock(0, 0, tick0 + 1000 + 5 * sample - 1, 0));
  endtask

  // words back into the bank, then the engine's status a clock later
  task automatic return_update();
    mw_bank_update(m_upd_ch, m_upd_gen, m_upd_carr, m_upd_code);
    idle_clock();
    idle = 1;
    @(posedge clk);
  endtask

  // the bank drops a sample in the clock after a used one, so the frame gets an idle clock
  task automatic close_frame();
    if (!idle) idle_clock();
  endtask

  // verdict
  task automatic finish_test(input string counted);
    $display("%0d checks, %0d errors, %0d samples", checks, errors, sample);
    if (checks == 0) $fatal(1, "no check made");
    if (errors != 0) $fatal(1, "%0d %s", errors, counted);
    $display("TEST PASSED");
    $finish;
  endtask
