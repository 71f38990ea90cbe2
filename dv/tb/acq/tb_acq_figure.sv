module tb_acq_figure;

  localparam int GROUPS = 16;
  localparam int BINS = 21;
  localparam int MS = 4;
  localparam int MAX_WORDS = 262144;
  localparam int CLOCKS_PER_SAMPLE = 5;
  localparam int ATTEMPTS = 4;
  localparam longint RUN_CLOCKS = 15_000_000;

  logic clk = 0;
  always #5 clk = ~clk;

  logic        rst_n = 0;
  logic        smp_valid = 0;
  logic [ 1:0] smp_data = 0;
  logic [47:0] tick = 0;
  logic        aid_valid = 0;
  logic [31:0] carr_aid = 0;
  logic [31:0] code_aid = 0;
  logic        acq_start = 0;
  logic        acq_abort = 0;
  logic [ 3:0] cfg_ch = 0;
  logic [ 2:0] cfg_scale = 3;
  logic [ 2:0] cfg_attempts = 3'(ATTEMPTS);
  logic        cfg_handover = 1;
  logic [31:0] cfg_if = 32'h4000_0000;
  logic [31:0] cfg_dopp = 0;
  logic [15:0] cfg_ratio = 16'h0180;
  logic [15:0] cfg_dwell = 16'h0300;
  wire         m_code_rd;
  wire  [ 8:0] m_code_addr;
  logic        m_code_rvalid = 0;
  logic [31:0] m_code_rdata = 0;
  logic [11:0] ch_enable = 12'hfff;
  logic        host_start_valid = 0;
  logic [ 3:0] host_start_ch = 0;
  logic        host_code_wr = 0;
  logic [ 8:0] host_code_addr = 0;
  wire         m_ho_valid;
  wire  [ 3:0] m_ho_ch;
  wire  [31:0] m_ho_carr;
  wire  [31:0] m_ho_code;
  wire  [ 9:0] m_ho_chip;
  wire  [31:0] m_ho_frac;
  wire  [47:0] m_ho_tx_tick;
  wire  [47:0] m_ho_tick;
  wire  [11:0] ho_drop_evt;
  wire         done_evt;
  wire         stat_busy;
  wire         stat_done;
  wire         stat_detected;
  wire         stat_aborted;
  wire         stat_handover;
  wire         stat_refused;
  wire         stat_ho_drop;
  wire  [ 2:0] stat_attempts;
  wire  [ 1:0] stat_state;
  wire  [24:0] res_peak;
  wire  [24:0] res_second;
  wire  [10:0] res_peak_phase;
  wire  [ 4:0] res_peak_bin;
  wire  [47:0] res_noise;
  wire  [24:0] res_dwell_peak;
  wire  [10:0] res_dwell_phase;
  wire  [ 5:0] res_dwell_bin;
  wire  [47:0] res_capt_tick;
  wire  [31:0] res_clocks;

  mw_acq #(
      .GROUPS(GROUPS),
      .BINS  (BINS),
      .MS    (MS)
  ) u_acq (
      .clk             (clk),
      .rst_n           (rst_n),
      .smp_valid       (smp_valid),
      .smp_data        (smp_data),
      .tick            (tick),
      .aid_valid       (aid_valid),
      .carr_aid        (carr_aid),
      .code_aid        (code_aid),
      .acq_start       (acq_start),
      .acq_abort       (acq_abort),
      .cfg_ch          (cfg_ch),
      .cfg_scale       (cfg_scale),
      .cfg_attempts    (cfg_attempts),
      .cfg_handover    (cfg_handover),
      .cfg_if          (cfg_if),
      .cfg_dopp        (cfg_dopp),
      .cfg_ratio       (cfg_ratio),
      .cfg_dwell       (cfg_dwell),
      .m_code_rd       (m_code_rd),
      .m_code_addr     (m_code_addr),
      .m_code_rvalid   (m_code_rvalid),
      .m_code_rdata    (m_code_rdata),
      .ch_enable       (ch_enable),
      .host_start_valid(host_start_valid),
      .host_start_ch   (host_start_ch),
      .host_code_wr    (host_code_wr),
      .host_code_addr  (host_code_addr),
      .m_ho_valid      (m_ho_valid),
      .m_ho_ch         (m_ho_ch),
      .m_ho_carr       (m_ho_carr),
      .m_ho_code       (m_ho_code),
      .m_ho_chip       (m_ho_chip),
      .m_ho_frac       (m_ho_frac),
      .m_ho_tx_tick    (m_ho_tx_tick),
      .m_ho_tick       (m_ho_tick),
      .ho_drop_evt     (ho_drop_evt),
      .done_evt        (done_evt),
      .stat_busy       (stat_busy),
      .stat_done       (stat_done),
      .stat_detected   (stat_detected),
      .stat_aborted    (stat_aborted),
      .stat_handover   (stat_handover),
      .stat_refused    (stat_refused),
      .stat_ho_drop    (stat_ho_drop),
      .stat_attempts   (stat_attempts),
      .stat_state      (stat_state),
      .res_peak        (res_peak),
      .res_second      (res_second),
      .res_peak_phase  (res_peak_phase),
      .res_peak_bin    (res_peak_bin),
      .res_noise       (res_noise),
      .res_dwell_peak  (res_dwell_peak),
      .res_dwell_phase (res_dwell_phase),
      .res_dwell_bin   (res_dwell_bin),
      .res_capt_tick   (res_capt_tick),
      .res_clocks      (res_clocks)
  );

  logic [31:0] sample_words[MAX_WORDS];
  logic [31:0] code_words[32];
  int sample_count;
  bit feeding = 0;
  int feed_index = 0;
  longint first_tick;
  longint cycle = 0;
  int current_run = -1;

  // samples on ticks that are multiples of five, sample 0 of the run first
  always @(posedge clk) begin
    cycle <= cycle + 1;
    tick <= tick + 48'd1;
    smp_valid <= 1'b0;
    if (feeding && (tick + 48'd1) % CLOCKS_PER_SAMPLE == 0) begin
      if (feed_index >= sample_count)
        $fatal(1, "run %0d: out of samples after %0d", current_run, feed_index);
      smp_valid <= 1'b1;
      smp_data  <= sample_words[feed_index/16][2*(feed_index%16)+:2];
      if (feed_index == 0) first_tick <= longint'(tick) + 1;
      feed_index <= feed_index + 1;
    end
  end

  // code port: one request at a time, answered three clocks after it is seen
  bit code_wait = 0;
  int code_delay;
  logic [8:0] code_address;
  always @(posedge clk) begin
    m_code_rvalid <= 1'b0;
    if (code_wait) begin
      if (code_delay == 0) begin
        m_code_rvalid <= 1'b1;
        m_code_rdata <= code_words[code_address[4:0]];
        code_wait <= 0;
      end else begin
        code_delay <= code_delay - 1;
      end
    end else if (rst_n && m_code_rd && !m_code_rvalid) begin
      if (m_code_addr[8:5] != cfg_ch) $fatal(1, "code read of word %0d", m_code_addr);
      code_wait <= 1;
      code_delay <= 2;
      code_address <= m_code_addr;
    end
  end

  // captures and handover of the current run
  int captures;
  logic [47:0] last_capt = 0;
  bit ho_seen;
  logic [3:0] ho_ch;
  longint ho_tick;
  longint ho_tx;
  int ho_chip;
  logic [31:0] ho_frac;
  logic [31:0] ho_carr;
  logic [31:0] ho_code;
  always @(posedge clk) begin
    if (rst_n && res_capt_tick != last_capt && res_capt_tick != 0) begin
      if (current_run < 0) $fatal(1, "capture outside a run");
      captures++;
      $display("CAPTURE %0d tick=%0d state=%0d attempt=%0d", current_run, res_capt_tick,
               stat_state, stat_attempts);
    end
    last_capt <= res_capt_tick;
    if (rst_n && (ho_drop_evt != 0 || stat_ho_drop))
      $fatal(1, "run %0d: handover dropped with the target enabled and untouched", current_run);
    if (rst_n && m_ho_valid) begin
      if (ho_seen || current_run < 0)
        $fatal(1, "run %0d: handover outside a search or twice", current_run);
      ho_seen = 1;
      ho_ch   = m_ho_ch;
      ho_tick = m_ho_tick;
      ho_tx   = m_ho_tx_tick;
      ho_chip = m_ho_chip;
      ho_frac = m_ho_frac;
      ho_carr = m_ho_carr;
      ho_code = m_ho_code;
    end
  end

  // results of one attempt
  typedef struct {
    logic [24:0] peak;
    logic [24:0] second;
    logic [47:0] noise;
    logic [10:0] peak_phase;
    logic [4:0]  peak_bin;
    logic [24:0] dwell_peak;
    logic [10:0] dwell_phase;
    logic [5:0]  dwell_bin;
  } results_t;

  function automatic results_t results_now();
    results_t now;
    now.peak = res_peak;
    now.second = res_second;
    now.noise = res_noise;
    now.peak_phase = res_peak_phase;
    now.peak_bin = res_peak_bin;
    now.dwell_peak = res_dwell_peak;
    now.dwell_phase = res_dwell_phase;
    now.dwell_bin = res_dwell_bin;
    return now;
  endfunction

  function automatic string results_text(input results_t r);
    return $sformatf(
        "peak=%0d second=%0d noise=%0d peak_phase=%0d peak_bin=%0d dwell_peak=%0d dwell_phase=%0d dwell_bin=%0d",
        r.peak,
        r.second,
        r.noise,
        r.peak_phase,
        r.peak_bin,
        r.dwell_peak,
        r.dwell_phase,
        $signed(
            r.dwell_bin
        )
    );
  endfunction

  task automatic load(input int number, input string dir);
    int fd;
    logic [31:0] word;
    fd = $fopen($sformatf("%s/run%02d_samples.hex", dir, number), "r");
    if (fd == 0) $fatal(1, "no samples for run %0d", number);
    sample_count = 0;
    while ($fscanf(
        fd, "%h\n", word
    ) == 1) begin
      if (sample_count / 16 >= MAX_WORDS)
        $fatal(1, "run %0d: more than %0d sample words", number, MAX_WORDS);
      sample_words[sample_count/16] = word;
      sample_count += 16;
    end
    $fclose(fd);
    if (sample_count == 0) $fatal(1, "no samples for run %0d", number);
    $readmemh($sformatf("%s/run%02d_code.hex", dir, number), code_words);
  endtask

  task automatic run(input int number, input string dir);
    longint began;
    int attempt;
    results_t held;
    load(number, dir);
    current_run = number;
    captures = 0;
    ho_seen = 0;

    // feed, start a few samples in
    @(negedge clk);
    feed_index = 0;
    feeding = 1;
    repeat (23) @(negedge clk);
    acq_start = 1;
    @(negedge clk);
    acq_start = 0;
    began = cycle;

    // an attempt's results hold until the clock in which the next attempt is counted
    attempt = 0;
    forever begin
      if (int'(stat_attempts) != attempt) begin
        if (attempt != 0)
          $display("ATTEMPT %0d attempt=%0d %s", number, attempt, results_text(held));
        if (int'(stat_attempts) != attempt + 1 || int'(stat_attempts) > ATTEMPTS)
          $fatal(1, "run %0d: attempt count %0d after %0d", number, stat_attempts, attempt);
        attempt = int'(stat_attempts);
      end
      held = results_now();
      if (done_evt) break;
      @(negedge clk);
      if (cycle - began > RUN_CLOCKS)
        $fatal(1, "run %0d: no end of search in %0d clocks", number, RUN_CLOCKS);
    end
    if (attempt == 0) $fatal(1, "run %0d: search ended with no attempt", number);
    $display("ATTEMPT %0d attempt=%0d %s", number, attempt, results_text(held));

    @(negedge clk);
    feeding = 0;
    if (stat_aborted || stat_refused || stat_busy || !stat_done || int'(stat_attempts) != attempt)
      $fatal(
          1,
          "run %0d: status busy %b done %b aborted %b refused %b attempts %0d",
          number,
          stat_busy,
          stat_done,
          stat_aborted,
          stat_refused,
          stat_attempts
      );
    if (captures < attempt || captures > 2 * attempt)
      $fatal(1, "run %0d: %0d captures in %0d attempts", number, captures, attempt);
    if (ho_seen != stat_handover)
      $fatal(1, "run %0d: handover strobe %b, status %b", number, ho_seen, stat_handover);
    $display(
        "RUN %0d clocks=%0d first_tick=%0d detected=%0d attempts=%0d ho_valid=%0d ho_ch=%0d ho_tick=%0d ho_tx=%0d ho_chip=%0d ho_frac=%0d ho_carr=%0d ho_code=%0d %s",
        number, res_clocks, first_tick, stat_detected, stat_attempts, ho_seen, ho_ch, ho_tick,
        ho_tx, ho_chip, ho_frac, ho_carr, ho_code, results_text(results_now()));
    current_run = -1;
  endtask

  initial begin
    string dir;
    int first;
    int count;
    int step;
    int ratio;
    int dwell;
    if (!$value$plusargs("out=%s", dir)) $fatal(1, "no +out= given");
    if (!$value$plusargs("first=%d", first)) first = 0;
    if (!$value$plusargs("count=%d", count)) count = 20;
    if (!$value$plusargs("step=%d", step)) step = 1;
    if ($value$plusargs("ratio=%h", ratio)) cfg_ratio = 16'(ratio);
    if ($value$plusargs("dwell=%h", dwell)) cfg_dwell = 16'(dwell);
    repeat (10) @(negedge clk);
    rst_n = 1;
    repeat (10) @(negedge clk);
    for (int index = 0; index < count; index++) run(first + index * step, dir);
    $display("TEST PASSED");
    $finish;
  end

endmodule
