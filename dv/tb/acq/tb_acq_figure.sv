module tb_acq_figure;

  localparam int GROUPS = 16;
  localparam int BINS = 21;
  localparam int MS = 4;
  localparam int MAX_WORDS = 65536;
  localparam int CLOCKS_PER_SAMPLE = 5;
  localparam longint RUN_CLOCKS = 6_000_000;

  logic clk = 0;
  always #5 clk = ~clk;

  logic         rst_n = 0;
  logic         smp_valid = 0;
  logic  [ 1:0] smp_data = 0;
  logic  [47:0] tick = 0;
  logic         aid_valid = 0;
  logic  [31:0] carr_aid = 0;
  logic  [31:0] code_aid = 0;
  logic         acq_start = 0;
  logic         acq_abort = 0;
  logic  [ 3:0] cfg_ch = 0;
  logic  [ 2:0] cfg_scale = 3;
  logic  [ 2:0] cfg_attempts = 1;
  logic         cfg_handover = 1;
  logic  [31:0] cfg_if = 32'h4000_0000;
  logic  [31:0] cfg_dopp = 0;
  logic  [15:0] cfg_ratio = 16'h0180;
  logic  [15:0] cfg_dwell = 16'h0300;
  wire          m_code_rd;
  wire   [ 8:0] m_code_addr;
  logic         m_code_rvalid = 0;
  logic  [31:0] m_code_rdata = 0;
  wire          m_ho_valid;
  wire   [ 3:0] m_ho_ch;
  wire   [31:0] m_ho_carr;
  wire   [31:0] m_ho_code;
  wire   [ 9:0] m_ho_chip;
  wire   [31:0] m_ho_frac;
  wire   [47:0] m_ho_tx_tick;
  wire   [47:0] m_ho_tick;
  wire          done_evt;
  wire          stat_busy;
  wire          stat_done;
  wire          stat_detected;
  wire          stat_aborted;
  wire          stat_handover;
  wire          stat_refused;
  wire   [ 2:0] stat_attempts;
  wire   [ 1:0] stat_state;
  wire   [24:0] res_peak;
  wire   [24:0] res_second;
  wire   [10:0] res_peak_phase;
  wire   [ 4:0] res_peak_bin;
  wire   [47:0] res_noise;
  wire   [24:0] res_dwell_peak;
  wire   [10:0] res_dwell_phase;
  wire   [ 5:0] res_dwell_bin;
  wire   [47:0] res_capt_tick;
  wire   [31:0] res_clocks;

  mw_acq #(
      .GROUPS(GROUPS),
      .BINS  (BINS),
      .MS    (MS)
  ) u_acq (
      .clk            (clk),
      .rst_n          (rst_n),
      .smp_valid      (smp_valid),
      .smp_data       (smp_data),
      .tick           (tick),
      .aid_valid      (aid_valid),
      .carr_aid       (carr_aid),
      .code_aid       (code_aid),
      .acq_start      (acq_start),
      .acq_abort      (acq_abort),
      .cfg_ch         (cfg_ch),
      .cfg_scale      (cfg_scale),
      .cfg_attempts   (cfg_attempts),
      .cfg_handover   (cfg_handover),
      .cfg_if         (cfg_if),
      .cfg_dopp       (cfg_dopp),
      .cfg_ratio      (cfg_ratio),
      .cfg_dwell      (cfg_dwell),
      .m_code_rd      (m_code_rd),
      .m_code_addr    (m_code_addr),
      .m_code_rvalid  (m_code_rvalid),
      .m_code_rdata   (m_code_rdata),
      .m_ho_valid     (m_ho_valid),
      .m_ho_ch        (m_ho_ch),
      .m_ho_carr      (m_ho_carr),
      .m_ho_code      (m_ho_code),
      .m_ho_chip      (m_ho_chip),
      .m_ho_frac      (m_ho_frac),
      .m_ho_tx_tick   (m_ho_tx_tick),
      .m_ho_tick      (m_ho_tick),
      .done_evt       (done_evt),
      .stat_busy      (stat_busy),
      .stat_done      (stat_done),
      .stat_detected  (stat_detected),
      .stat_aborted   (stat_aborted),
      .stat_handover  (stat_handover),
      .stat_refused   (stat_refused),
      .stat_attempts  (stat_attempts),
      .stat_state     (stat_state),
      .res_peak       (res_peak),
      .res_second     (res_second),
      .res_peak_phase (res_peak_phase),
      .res_peak_bin   (res_peak_bin),
      .res_noise      (res_noise),
      .res_dwell_peak (res_dwell_peak),
      .res_dwell_phase(res_dwell_phase),
      .res_dwell_bin  (res_dwell_bin),
      .res_capt_tick  (res_capt_tick),
      .res_clocks     (res_clocks)
  );

  logic [31:0] sample_words[MAX_WORDS];
  logic [31:0] code_words[32];
  int sample_count;
  bit feeding = 0;
  int feed_index = 0;
  longint first_tick;
  longint cycle = 0;

  // samples on ticks that are multiples of five, sample 0 of the run first
  always @(posedge clk) begin
    cycle <= cycle + 1;
    tick <= tick + 48'd1;
    smp_valid <= 1'b0;
    if (feeding && (tick + 48'd1) % CLOCKS_PER_SAMPLE == 0) begin
      if (feed_index >= sample_count) $fatal(1, "run out of samples after %0d", feed_index);
      smp_valid <= 1'b1;
      smp_data <= sample_words[feed_index/16][2*(feed_index%16)+:2];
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
  longint capture_tick[$];
  int capture_state[$];
  logic [47:0] last_capt = 0;
  bit ho_seen;
  longint ho_tick;
  longint ho_tx;
  int ho_chip;
  logic [31:0] ho_frac;
  logic [31:0] ho_carr;
  logic [31:0] ho_code;
  always @(posedge clk) begin
    if (rst_n && res_capt_tick != last_capt && res_capt_tick != 0) begin
      capture_tick.push_back(longint'(res_capt_tick));
      capture_state.push_back(int'(stat_state));
    end
    last_capt <= res_capt_tick;
    if (rst_n && m_ho_valid) begin
      if (ho_seen) $fatal(1, "second handover in one search");
      ho_seen = 1;
      ho_tick = m_ho_tick;
      ho_tx = m_ho_tx_tick;
      ho_chip = m_ho_chip;
      ho_frac = m_ho_frac;
      ho_carr = m_ho_carr;
      ho_code = m_ho_code;
    end
  end

  task automatic run(input int number, input string dir);
    longint began;
    longint main_tick;
    longint dwell_tick;
    string line;
    for (int index = 0; index < MAX_WORDS; index++) sample_words[index] = 'x;
    $readmemh($sformatf("%s/run%02d_samples.hex", dir, number), sample_words);
    $readmemh($sformatf("%s/run%02d_code.hex", dir, number), code_words);
    sample_count = 0;
    while (sample_count / 16 < MAX_WORDS && !$isunknown(sample_words[sample_count/16]))
      sample_count += 16;
    if (sample_count == 0) $fatal(1, "no samples for run %0d", number);
    capture_tick.delete();
    capture_state.delete();
    ho_seen = 0;

    // feed, start a few samples in, and wait for the end of the search
    @(negedge clk);
    feed_index = 0;
    feeding = 1;
    repeat (23) @(negedge clk);
    acq_start = 1;
    @(negedge clk);
    acq_start = 0;
    began = cycle;
    while (!done_evt) begin
      @(negedge clk);
      if (cycle - began > RUN_CLOCKS) $fatal(1, "run %0d: no end of search in %0d clocks", number, RUN_CLOCKS);
    end
    @(negedge clk);
    feeding = 0;
    if (stat_aborted || stat_refused || stat_attempts != 3'd1 || stat_busy || !stat_done)
      $fatal(1, "run %0d: status busy %b done %b aborted %b refused %b attempts %0d", number,
             stat_busy, stat_done, stat_aborted, stat_refused, stat_attempts);
    if (capture_tick.size() < 1 || capture_tick.size() > 2 || capture_state[0] != 1 ||
        capture_tick.size() == 2 && capture_state[1] != 3)
      $fatal(1, "run %0d: captures %p in states %p", number, capture_tick, capture_state);
    main_tick = capture_tick[0];
    dwell_tick = capture_tick.size() == 2 ? capture_tick[1] : -1;
    if (ho_seen != stat_handover) $fatal(1, "run %0d: handover strobe %b, status %b", number, ho_seen, stat_handover);
    $display("RUN %0d clocks=%0d first_tick=%0d main_tick=%0d dwell_tick=%0d peak=%0d second=%0d noise=%0d peak_phase=%0d peak_bin=%0d dwell_peak=%0d dwell_phase=%0d dwell_bin=%0d detected=%0d attempts=%0d ho_valid=%0d ho_tick=%0d ho_tx=%0d ho_chip=%0d ho_frac=%0d ho_carr=%0d ho_code=%0d",
             number, res_clocks, first_tick, main_tick, dwell_tick, res_peak, res_second, res_noise,
             res_peak_phase, res_peak_bin, res_dwell_peak, res_dwell_phase, $signed(res_dwell_bin),
             stat_detected, stat_attempts, ho_seen, ho_tick, ho_tx, ho_chip, ho_frac, ho_carr,
             ho_code);
  endtask

  initial begin
    string dir;
    int first;
    int count;
    int ratio;
    int dwell;
    if (!$value$plusargs("out=%s", dir)) $fatal(1, "no +out= given");
    if (!$value$plusargs("first=%d", first)) first = 0;
    if (!$value$plusargs("count=%d", count)) count = 20;
    if ($value$plusargs("ratio=%h", ratio)) cfg_ratio = 16'(ratio);
    if ($value$plusargs("dwell=%h", dwell)) cfg_dwell = 16'(dwell);
    repeat (10) @(negedge clk);
    rst_n = 1;
    repeat (10) @(negedge clk);
    for (int number = first; number < first + count; number++) run(number, dir);
    $display("TEST PASSED");
    $finish;
  end

endmodule
