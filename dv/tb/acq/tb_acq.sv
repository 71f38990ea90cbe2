`include "mw_defs.vh"

module tb_acq;

  localparam GROUPS = `MW_ACQ_GROUPS;
  localparam BINS = `MW_ACQ_BINS;
  localparam MS = `MW_ACQ_MS;
  localparam SAMPLES = `MW_ACQ_MS_SAMPLES * MS;
  localparam WORDS = (SAMPLES + 7) / 8;
  localparam TAPS = `MW_ACQ_TAPS;
  localparam TICK_W = `MW_TICK_W;
  localparam CELL_W = `MW_ACQ_CELL_W;
  localparam ACC_W = `MW_ACQ_ACC_W;

  localparam MAX_SAMPLES = 1 << 20;
  localparam MAX_PLAN = 1024;
  localparam MAX_AIDS = 256;
  localparam MAX_CAPTURES = 16;
  localparam MAX_SEARCHES = 16;
  localparam SETTLE = 600;
  localparam MAX_ERRORS = 20;

  // a step may wait for at most two searches and two captures at the slowest cadence
  localparam longint STEP_LIMIT = longint'(2) * (GROUPS * BINS + 3) * (TAPS + SAMPLES + 600) +
      longint'(160) * SAMPLES + 20000;
  localparam longint TEST_LIMIT = longint'(40) * STEP_LIMIT;

  localparam OP_CFG = 1;
  localparam OP_SEND = 2;
  localparam OP_CADENCE = 3;
  localparam OP_START = 4;
  localparam OP_CAPTURE = 5;
  localparam OP_DWELL_END = 6;
  localparam OP_DONE = 7;
  localparam OP_ABORT = 8;
  localparam OP_WAIT = 9;
  localparam OP_WAIT_DUMPS = 10;
  localparam OP_RESET = 11;
  localparam OP_IDLE_CHECK = 12;
  localparam OP_START_ABORT = 13;
  localparam OP_AT_DONE = 14;
  localparam OP_TOUCH = 15;
  localparam OP_STEP = 16;

  localparam STEP_NOW = 0;
  localparam STEP_WITH_SAMPLE = 1;
  localparam STEP_AFTER_SAMPLE = 2;

  localparam WAIT = 0;
  localparam ON_TIME = 1;
  localparam HANDOVER_PASSES = 1;
  localparam HANDOVER_FAILS = 2;

  localparam AT_START = 1;
  localparam AT_ABORT = 2;
  localparam TOUCH_START = 4;
  localparam TOUCH_ENABLE = 8;
  localparam TOUCH_CODE = 16;

  localparam REC_CAPTURE = 1;
  localparam REC_WORD = 2;
  localparam REC_DUMP = 3;
  localparam REC_MAX = 4;
  localparam REC_PEAK = 5;
  localparam REC_HANDOVER = 6;
  localparam REC_RESULT = 7;

  localparam CHECK_MAIN = 1;
  localparam CHECK_DWELL = 2;
  localparam CHECK_REFUSED = 4;

  logic clk = 0;
  always #5 clk = ~clk;

  // unit ports
  logic rst_n = 0;
  logic smp_valid = 0;
  logic [1:0] smp_data = 0;
  logic [TICK_W-1:0] tick = 0;
  logic tstep_stb = 0;
  logic [`MW_STEP_W-1:0] tstep_ticks = 0;
  // the tick moves by a step from the clock after its strobe
  logic [TICK_W-1:0] tick_shift = 0;
  logic [TICK_W-1:0] shift_pending = 0;
  logic aid_valid = 0;
  logic [`MW_NCO_W-1:0] carr_aid = 0;
  logic [`MW_NCO_W-1:0] code_aid = 0;
  logic acq_start = 0;
  logic acq_abort = 0;
  logic [`MW_CH_W-1:0] cfg_ch = 0;
  logic [`MW_ACQ_SCALE_W-1:0] cfg_scale = 0;
  logic [`MW_ACQ_ATTEMPT_W-1:0] cfg_attempts = 0;
  logic cfg_handover = 0;
  logic [31:0] cfg_if = 0;
  logic [31:0] cfg_dopp = 0;
  logic [`MW_ACQ_THRESH_W-1:0] cfg_ratio = 0;
  logic [`MW_ACQ_THRESH_W-1:0] cfg_dwell = 0;
  logic [`MW_NCH-1:0] ch_enable = '1;
  logic host_start_valid = 0;
  logic [`MW_CH_W-1:0] host_start_ch = 0;
  logic host_code_wr = 0;
  logic [`MW_CODE_AW-1:0] host_code_addr = 0;
  wire [`MW_NCH-1:0] ho_drop_evt;
  wire stat_ho_drop;
  wire m_code_rd;
  wire [`MW_CODE_AW-1:0] m_code_addr;
  logic m_code_rvalid = 0;
  logic [31:0] m_code_rdata = 0;
  wire m_ho_valid;
  wire [`MW_CH_W-1:0] m_ho_ch;
  wire [`MW_NCO_W-1:0] m_ho_carr;
  wire [`MW_NCO_W-1:0] m_ho_code;
  wire [`MW_CHIP_W-1:0] m_ho_chip;
  wire [`MW_NCO_W-1:0] m_ho_frac;
  wire [TICK_W-1:0] m_ho_tx_tick;
  wire [TICK_W-1:0] m_ho_tick;
  wire done_evt;
  wire stat_busy;
  wire stat_done;
  wire stat_detected;
  wire stat_aborted;
  wire stat_handover;
  wire stat_refused;
  wire [`MW_ACQ_ATTEMPT_W-1:0] stat_attempts;
  wire [`MW_ACQ_STATE_W-1:0] stat_state;
  wire [CELL_W-1:0] res_peak;
  wire [CELL_W-1:0] res_second;
  wire [`MW_ACQ_PHASE_W-1:0] res_peak_phase;
  wire [`MW_ACQ_BIN_W-1:0] res_peak_bin;
  wire [`MW_ACQ_NOISE_W-1:0] res_noise;
  wire [CELL_W-1:0] res_dwell_peak;
  wire [`MW_ACQ_PHASE_W-1:0] res_dwell_phase;
  wire [`MW_ACQ_DBIN_W-1:0] res_dwell_bin;
  wire [TICK_W-1:0] res_capt_tick;
  wire [`MW_ACQ_COUNT_W-1:0] res_clocks;

  mw_acq #(
      .GROUPS(GROUPS),
      .BINS  (BINS),
      .MS    (MS)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .smp_valid      (smp_valid),
      .smp_data       (smp_data),
      .tick           (tick),
      .tstep_stb      (tstep_stb),
      .tstep_ticks    (tstep_ticks),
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
      .ch_enable      (ch_enable),
      .host_start_valid(host_start_valid),
      .host_start_ch  (host_start_ch),
      .host_code_wr   (host_code_wr),
      .host_code_addr (host_code_addr),
      .ho_drop_evt    (ho_drop_evt),
      .stat_ho_drop   (stat_ho_drop),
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

  // internal interfaces
  wire cap_req = dut.u_capture.cap_req;
  wire cap_done = dut.u_capture.cap_done;
  wire cap_we = dut.u_capture.ram_we;
  wire [9:0] cap_addr = dut.u_capture.ram_addr;
  wire [63:0] cap_wdata = dut.u_capture.ram_wdata;
  wire [TICK_W-1:0] cap_tick = dut.u_capture.cap_tick;
  wire [31:0] cap_carr_aid = dut.u_capture.cap_carr_aid;
  wire [31:0] cap_code_aid = dut.u_capture.cap_code_aid;
  wire [31:0] cap_start_count = dut.u_capture.cap_start_count;
  wire search_rd = dut.u_search.ram_rd;
  wire [9:0] search_addr = dut.u_search.ram_addr;
  wire pass_valid = dut.u_search.s_pass_valid;
  wire pass_ready = dut.u_search.s_pass_ready;
  wire [10:0] pass_k0 = dut.u_search.s_pass_k0;
  wire pass_first = dut.u_search.s_pass_first;
  wire pass_main = dut.u_search.s_pass_main;
  wire dump_valid = dut.u_search.dump_valid;
  wire [TAPS*2*ACC_W-1:0] dump_sums = dut.u_search.dump_sums;
  wire dump_ms_first = dut.u_search.dump_ms_first;
  wire dump_ms_last = dut.u_search.dump_ms_last;
  wire [10:0] dump_k0 = dut.u_search.dump_k0;
  wire [4:0] dump_tag = dut.u_search.dump_tag;
  wire dump_first = dut.u_search.dump_first;
  wire dump_last = dut.u_search.dump_last;
  wire dump_main = dut.u_search.dump_main;
  wire max_valid = dut.u_noncoh.m_max_valid;
  wire [6:0] max_tap = dut.u_noncoh.m_max_tap;
  wire [11:0] max_phase = dut.u_noncoh.m_max_phase;
  wire [CELL_W-1:0] max_value = dut.u_noncoh.m_max_value;
  wire [4:0] max_tag = dut.u_noncoh.m_max_tag;
  wire max_main = dut.u_noncoh.m_max_main;
  wire max_end = dut.u_noncoh.m_max_end;
  wire [`MW_ACQ_NOISE_W-1:0] noise_sum = dut.u_noncoh.noise_sum;
  wire peak_done = dut.u_peak.done;
  wire [CELL_W-1:0] peak_value = dut.u_peak.peak_value;
  wire [10:0] peak_phase = dut.u_peak.peak_phase;
  wire [4:0] peak_bin = dut.u_peak.peak_bin;
  wire [CELL_W-1:0] second_value = dut.u_peak.second_value;

  // stimulus
  string out_dir;
  logic [1:0] samples[MAX_SAMPLES];
  int sample_count;
  logic [TICK_W-1:0] tick0;
  logic [31:0] code_ram[384];
  int aid_count = 0;
  int aid_index[MAX_AIDS];
  int aid_with[MAX_AIDS];
  logic [31:0] aid_carr[MAX_AIDS];
  logic [31:0] aid_code[MAX_AIDS];
  int plan_count = 0;
  int plan_op[MAX_PLAN];
  logic [63:0] plan_arg[MAX_PLAN][8];

  // expected records
  typedef struct packed {
    logic [7:0]  sid;
    logic [10:0] k0;
    logic [4:0]  tag;
    logic first;
    logic last;
    logic main;
    logic ms_first;
    logic ms_last;
  } dump_t;
  typedef struct packed {
    logic [7:0]  sid;
    logic [6:0]  tap;
    logic [11:0] phase;
    logic [CELL_W-1:0] value;
    logic [4:0]  tag;
    logic main;
    logic last;
  } max_t;
  typedef struct packed {
    logic [7:0]  sid;
    logic [CELL_W-1:0] value;
    logic [10:0] phase;
    logic [4:0]  bin;
    logic [CELL_W-1:0] second;
    logic [47:0] noise;
  } peak_t;
  typedef struct packed {
    logic [7:0]  sid;
    logic [3:0]  ch;
    logic [31:0] carr;
    logic [31:0] code;
    logic [9:0]  chip;
    logic [31:0] frac;
    logic [TICK_W-1:0] tx_tick;
    logic [TICK_W-1:0] start_tick;
    logic dropped;
  } ho_t;

  dump_t exp_dump[$];
  logic [2*ACC_W-1:0] exp_sums[$];
  max_t exp_max[$];
  peak_t exp_peak[$];
  ho_t exp_ho[$];

  int cap_known[MAX_CAPTURES];
  int cap_sid[MAX_CAPTURES];
  logic [TICK_W-1:0] cap_tick_e[MAX_CAPTURES];
  logic [31:0] cap_carr_e[MAX_CAPTURES];
  logic [31:0] cap_code_e[MAX_CAPTURES];
  logic [31:0] cap_count_e[MAX_CAPTURES];
  int cap_dwell_e[MAX_CAPTURES];
  int cap_attempt_e[MAX_CAPTURES];
  logic [63:0] exp_word[MAX_CAPTURES*1024];

  localparam RESULT_FIELDS = 18;
  int res_known[MAX_SEARCHES];
  int checked[MAX_SEARCHES];
  logic [63:0] res_e[MAX_SEARCHES][RESULT_FIELDS];

  // +code_slow: every code reply takes 15 clocks, and an abort must meet a read in flight
  bit code_slow = 0;
  int code_state = 0;

  // bookkeeping
  longint cycle = 0;
  int checks = 0;
  int errors = 0;

  task automatic fail(input string message);
    $display("ERROR cycle %0d: %s", cycle, message);
    errors++;
    if (errors >= MAX_ERRORS) $fatal(1, "too many errors");
  endtask

  task automatic check_wide(input string what, input logic [255:0] seen, input logic [255:0] wanted);
    checks++;
    if (seen !== wanted) fail($sformatf("%s: seen %0h, expected %0h", what, seen, wanted));
  endtask

  task automatic check64(input string what, input logic [63:0] seen, input logic [63:0] wanted);
    checks++;
    if (seen !== wanted) fail($sformatf("%s: seen %0h, expected %0h", what, seen, wanted));
  endtask

  function automatic logic [TICK_W-1:0] tick_of(input int n);
    return tick0 + TICK_W'(5) * TICK_W'(n) + tick_shift;
  endfunction

  task automatic load_files();
    int fd;
    int code;
    int kind;
    logic [63:0] v[RESULT_FIELDS];
    int file_groups;
    int file_bins;
    int file_ms;
    dump_t dump;
    max_t entry;
    peak_t peak;
    ho_t ho;
    if (!$value$plusargs("out=%s", out_dir)) $fatal(1, "no +out=DIR");

    fd = $fopen({out_dir, "/sizes.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/sizes.txt", out_dir);
    code = $fscanf(fd, "%d %d %d\n", file_groups, file_bins, file_ms);
    $fclose(fd);
    if (code != 3 || file_groups != GROUPS || file_bins != BINS || file_ms != MS)
      $fatal(1, "stimulus is for sizes %0d %0d %0d, the build has %0d %0d %0d", file_groups, file_bins, file_ms,
             GROUPS, BINS, MS);

    fd = $fopen({out_dir, "/samples.hex"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/samples.hex", out_dir);
    code = $fscanf(fd, "%d %h\n", sample_count, tick0);
    if (code != 2 || sample_count > MAX_SAMPLES) $fatal(1, "bad samples.hex header");
    for (int n = 0; n < sample_count; n++) begin
      code = $fscanf(fd, "%h\n", samples[n]);
      if (code != 1) $fatal(1, "samples.hex: short at %0d", n);
    end
    $fclose(fd);

    fd = $fopen({out_dir, "/code.hex"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/code.hex", out_dir);
    for (int a = 0; a < 384; a++) begin
      code = $fscanf(fd, "%h\n", code_ram[a]);
      if (code != 1) $fatal(1, "code.hex: short at %0d", a);
    end
    $fclose(fd);

    fd = $fopen({out_dir, "/aids.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/aids.txt", out_dir);
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%d %d %h %h\n", aid_index[aid_count], aid_with[aid_count],
                     aid_carr[aid_count], aid_code[aid_count]);
      if (code == 4) aid_count++;
      else if (code > 0) $fatal(1, "aids.txt: unparsed line after %0d", aid_count);
      else break;
      if (aid_count >= MAX_AIDS) $fatal(1, "too many aid events");
    end
    $fclose(fd);

    fd = $fopen({out_dir, "/plan.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/plan.txt", out_dir);
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%h %h %h %h %h %h %h %h %h\n", plan_op[plan_count],
                     plan_arg[plan_count][0], plan_arg[plan_count][1], plan_arg[plan_count][2],
                     plan_arg[plan_count][3], plan_arg[plan_count][4], plan_arg[plan_count][5],
                     plan_arg[plan_count][6], plan_arg[plan_count][7]);
      if (code == 9) plan_count++;
      else if (code > 0) $fatal(1, "plan.txt: unparsed line after step %0d", plan_count);
      else break;
      if (plan_count >= MAX_PLAN) $fatal(1, "plan too long");
    end
    $fclose(fd);

    for (int c = 0; c < MAX_CAPTURES; c++) cap_known[c] = 0;
    for (int s = 0; s < MAX_SEARCHES; s++) begin
      res_known[s] = 0;
      checked[s] = 0;
    end
    fd = $fopen({out_dir, "/expected.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/expected.txt", out_dir);
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%h", kind);
      if (code != 1) break;
      case (kind)
        REC_CAPTURE: begin
          code = $fscanf(fd, "%h %h %h %h %h %h %h %h\n", v[0], v[1], v[2], v[3], v[4], v[5], v[6],
                         v[7]);
          if (code != 8 || v[0] >= MAX_CAPTURES) $fatal(1, "expected.txt: bad capture record");
          cap_known[v[0]] = 1;
          cap_sid[v[0]] = int'(v[1]);
          cap_tick_e[v[0]] = v[2][TICK_W-1:0];
          cap_carr_e[v[0]] = v[3][31:0];
          cap_code_e[v[0]] = v[4][31:0];
          cap_count_e[v[0]] = v[5][31:0];
          cap_dwell_e[v[0]] = int'(v[6]);
          cap_attempt_e[v[0]] = int'(v[7]);
        end
        REC_WORD: begin
          code = $fscanf(fd, "%h %h %h\n", v[0], v[1], v[2]);
          if (code != 3 || v[0] >= MAX_CAPTURES || v[1] >= 1024)
            $fatal(1, "expected.txt: bad word record");
          exp_word[v[0]*1024+v[1]] = v[2];
        end
        REC_DUMP: begin
          code = $fscanf(fd, "%h %h %h %h %h %h %h %h\n", v[0], v[1], v[2], v[3], v[4], v[5], v[6],
                         v[7]);
          if (code != 8) $fatal(1, "expected.txt: bad dump record");
          dump.sid = v[0][7:0];
          dump.k0 = v[1][10:0];
          dump.tag = v[2][4:0];
          dump.first = v[3][0];
          dump.last = v[4][0];
          dump.main = v[5][0];
          dump.ms_first = v[6][0];
          dump.ms_last = v[7][0];
          exp_dump.push_back(dump);
          for (int j = 0; j < TAPS; j++) begin
            code = $fscanf(fd, "%h %h\n", v[0], v[1]);
            if (code != 2) $fatal(1, "expected.txt: short dump");
            exp_sums.push_back({v[1][ACC_W-1:0], v[0][ACC_W-1:0]});
          end
        end
        REC_MAX: begin
          code = $fscanf(fd, "%h %h %h %h %h %h %h\n", v[0], v[1], v[2], v[3], v[4], v[5], v[6]);
          if (code != 7) $fatal(1, "expected.txt: bad maximum record");
          entry.sid = v[0][7:0];
          entry.tap = v[1][6:0];
          entry.phase = v[2][11:0];
          entry.value = v[3][CELL_W-1:0];
          entry.tag = v[4][4:0];
          entry.main = v[5][0];
          entry.last = v[6][0];
          exp_max.push_back(entry);
        end
        REC_PEAK: begin
          code = $fscanf(fd, "%h %h %h %h %h %h\n", v[0], v[1], v[2], v[3], v[4], v[5]);
          if (code != 6) $fatal(1, "expected.txt: bad peak record");
          peak.sid = v[0][7:0];
          peak.value = v[1][CELL_W-1:0];
          peak.phase = v[2][10:0];
          peak.bin = v[3][4:0];
          peak.second = v[4][CELL_W-1:0];
          peak.noise = v[5][47:0];
          exp_peak.push_back(peak);
        end
        REC_HANDOVER: begin
          code = $fscanf(fd, "%h %h %h %h %h %h %h %h %h\n", v[0], v[1], v[2], v[3], v[4], v[5],
                         v[6], v[7], v[8]);
          if (code != 9) $fatal(1, "expected.txt: bad handover record");
          ho.sid = v[0][7:0];
          ho.ch = v[1][3:0];
          ho.carr = v[2][31:0];
          ho.code = v[3][31:0];
          ho.chip = v[4][9:0];
          ho.frac = v[5][31:0];
          ho.tx_tick = v[6][TICK_W-1:0];
          ho.start_tick = v[7][TICK_W-1:0];
          ho.dropped = v[8][0];
          exp_ho.push_back(ho);
        end
        REC_RESULT: begin
          code = $fscanf(fd, "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n", v[0],
                         v[1], v[2], v[3], v[4], v[5], v[6], v[7], v[8], v[9], v[10], v[11], v[12],
                         v[13], v[14], v[15], v[16], v[17]);
          if (code != RESULT_FIELDS || v[0] >= MAX_SEARCHES)
            $fatal(1, "expected.txt: bad result record");
          res_known[v[0]] = 1;
          for (int k = 0; k < RESULT_FIELDS; k++) res_e[v[0]][k] = v[k];
        end
        default: $fatal(1, "expected.txt: unknown record %0d", kind);
      endcase
    end
    $fclose(fd);
    code_slow = $test$plusargs("code_slow");
    $display("loaded %0d samples, %0d plan steps, %0d dumps, %0d maxima, %0d peaks, %0d handovers",
             sample_count, plan_count, exp_dump.size(), exp_max.size(), exp_peak.size(),
             exp_ho.size());
  endtask

  // search state
  int active = 0;
  int sid = 0;
  int search_ch = 0;
  longint start_cycle = 0;
  longint abort_cycle = -10;
  int aborting = 0;
  int clear_check_at = -1;
  int refused_check_at = -1;
  int refused_idle = 0;
  logic [255:0] snapshot;
  int dumps_seen = 0;
  int handovers_seen = 0;
  int dwell_end_seen = 0;
  longint done_cycle = 0;
  int results_checked = 0;
  int capture_index = -1;
  int capture_words = 0;
  logic [1023:0] capture_written;
  logic [1023:0] search_written;
  int capreq_pending = 0;
  int capreq_n = 0;
  int code_reads = 0;
  logic [31:0] code_read_mask;
  int reset_check_at = -1;
  ho_t last_ho;
  int last_ho_valid = 0;
  int drops_seen = 0;
  longint post_check_at = -1;
  logic [255:0] post_status;
  logic post_refused;
  logic [31:0] post_clocks;
  int deferred_sid = 0;
  longint deferred_cycle = 0;
  longint ho_sample_clock = 0;
  int ho_armed = 0;
  int step_armed = 0;
  logic [`MW_STEP_W-1:0] step_armed_ticks = 0;
  longint pass_taken[$];
  longint main_first_pass = 0;
  int dump_ms = 0;
  int sampled_now = 0;

  // code port responder
  int code_delay = 0;
  logic [`MW_CODE_AW-1:0] code_addr;

  // stream and plan
  int pc = 0;
  int step_state = 0;
  longint step_cycle = 0;
  int next_n = 0;
  int aid_ptr = 0;
  int cadence = 5;
  int gap_left = 0;
  int send_left = 0;
  int wait_left = 0;
  int last_n = -1;
  int lag = 0;
  // strict stream: every sample spacing clocks after the one before, across plan steps
  int strict = 0;
  int spacing = 5;
  longint last_sample_cycle = -1000;
  int capture_due = -1;
  // the model's outcome of the coming handover sample, and stat_attempts after a failing one
  int ho_verdict = 0;
  int ho_attempts = 0;
  int reset_left = 0;

  function automatic logic [255:0] status_word();
    return {
      stat_ho_drop,
      stat_busy,
      stat_done,
      stat_detected,
      stat_aborted,
      stat_handover,
      stat_attempts,
      stat_state,
      res_peak,
      res_second,
      res_peak_phase,
      res_peak_bin,
      res_noise,
      res_dwell_peak,
      res_dwell_phase,
      res_dwell_bin,
      res_capt_tick
    };
  endfunction

  function automatic logic [255:0] status_rest();
    return {
      stat_ho_drop,
      stat_done,
      stat_detected,
      stat_aborted,
      stat_handover,
      stat_attempts,
      res_peak,
      res_second,
      res_peak_phase,
      res_peak_bin,
      res_noise,
      res_dwell_peak,
      res_dwell_phase,
      res_dwell_bin,
      res_capt_tick
    };
  endfunction

  task automatic flush_search(input int which);
    while (exp_dump.size() > 0 && exp_dump[0].sid == which) begin
      void'(exp_dump.pop_front());
      for (int j = 0; j < TAPS; j++) void'(exp_sums.pop_front());
    end
    while (exp_max.size() > 0 && exp_max[0].sid == which) void'(exp_max.pop_front());
    while (exp_peak.size() > 0 && exp_peak[0].sid == which) void'(exp_peak.pop_front());
    while (exp_ho.size() > 0 && exp_ho[0].sid == which) void'(exp_ho.pop_front());
  endtask

  // every search leaves nothing expected behind
  task automatic check_consumed(input int which);
    checks++;
    if (exp_dump.size() > 0 && exp_dump[0].sid == which)
      fail($sformatf("search %0d ended with %0d dumps missing", which, exp_dump.size()));
    if (exp_max.size() > 0 && exp_max[0].sid == which)
      fail($sformatf("search %0d ended with bin maxima missing", which));
    if (exp_peak.size() > 0 && exp_peak[0].sid == which)
      fail($sformatf("search %0d ended with a peak result missing", which));
    if (exp_ho.size() > 0 && exp_ho[0].sid == which)
      fail($sformatf("search %0d ended without its handover", which));
    flush_search(which);
  endtask

  task automatic check_result();
    logic [63:0] e[RESULT_FIELDS];
    int mask;
    if (!res_known[sid]) $fatal(1, "search %0d ended, but the model ends it by a reset", sid);
    for (int k = 0; k < RESULT_FIELDS; k++) e[k] = res_e[sid][k];
    mask = int'(e[1]);
    check64("stat_busy in the done_evt clock", stat_busy, 1);
    check64("stat_done in the done_evt clock", stat_done, 1);
    check64("stat_detected", stat_detected, e[11]);
    check64("stat_handover", stat_handover, e[12]);
    check64("stat_aborted", stat_aborted, e[13]);
    if (mask & CHECK_REFUSED) check64("stat_refused", stat_refused, e[14]);
    check64("stat_attempts", stat_attempts, e[15]);
    check64("stat_ho_drop", stat_ho_drop, e[16]);
    check64("dropped handovers", drops_seen, e[16]);
    if (mask & CHECK_MAIN) begin
      check64("res_peak", res_peak, e[2]);
      check64("res_second", res_second, e[3]);
      check64("res_peak_phase", res_peak_phase, e[4]);
      check64("res_peak_bin", res_peak_bin, e[5]);
      check64("res_noise", res_noise, e[6]);
    end
    if (mask & CHECK_DWELL) begin
      check64("res_dwell_peak", res_dwell_peak, e[7]);
      check64("res_dwell_phase", res_dwell_phase, e[8]);
      check64("res_dwell_bin", res_dwell_bin, e[9]);
    end
    check64("res_capt_tick", res_capt_tick, e[10]);
    check64("res_clocks", res_clocks, done_cycle - start_cycle);
    check64("handover records", handovers_seen, e[12]);
    if ((e[12] != 0 && handovers_seen == 1) || (e[16] != 0 && drops_seen == 1))
      check_wide("m_ho_* hold until the next record", {
                 m_ho_ch, m_ho_carr, m_ho_code, m_ho_chip, m_ho_frac, m_ho_tx_tick, m_ho_tick}, {
                 last_ho.ch, last_ho.carr, last_ho.code, last_ho.chip, last_ho.frac,
                 last_ho.tx_tick, last_ho.start_tick});
    if (e[13] != 0) flush_search(sid);
    else begin
      check64("code words read", code_reads, 32);
      check64("code words read once each", code_read_mask, 32'hffff_ffff);
      check_consumed(sid);
    end
    results_checked++;
    checked[sid] = 1;
  endtask

  task automatic monitor();
    // the clock that just ended
    if (!rst_n) return;

    if (reset_check_at == cycle) begin
      check_wide("status and results right after reset", status_word(), 256'(0));
      check64("stat_refused right after reset", stat_refused, 0);
      check64("done_evt right after reset", done_evt, 0);
      check64("m_ho_valid right after reset", m_ho_valid, 0);
    end

    // start, refused start
    if (clear_check_at == cycle) begin
      check64("stat_busy after start", stat_busy, 1);
      check_wide("status cleared by start (done detected aborted handover refused ho_drop)", {
                 stat_done, stat_detected, stat_aborted, stat_handover, stat_refused, stat_ho_drop},
                 0);
      check_wide("results cleared by start (peak second phase bin noise)", {
                 res_peak, res_second, res_peak_phase, res_peak_bin, res_noise}, 0);
      check_wide("results cleared by start (dwell peak phase bin, capture tick)", {
                 res_dwell_peak, res_dwell_phase, res_dwell_bin, res_capt_tick}, 0);
      check64("res_clocks one clock after the start", res_clocks, 1);
      if (last_ho_valid)
        check_wide("m_ho_* hold across a start", {
                   m_ho_ch, m_ho_carr, m_ho_code, m_ho_chip, m_ho_frac, m_ho_tx_tick, m_ho_tick}, {
                   last_ho.ch, last_ho.carr, last_ho.code, last_ho.chip, last_ho.frac,
                   last_ho.tx_tick, last_ho.start_tick});
      checks++;
      if (!cap_req) fail("no capture request in the clock after the start");
    end
    if (refused_check_at == cycle + 1 && refused_idle) snapshot = status_word();
    if (refused_check_at == cycle) begin
      check64("stat_refused after a refused start", stat_refused, 1);
      if (refused_idle) begin
        check_wide("a refused start changes nothing", status_word(), snapshot);
        check64("a refused start starts nothing", {stat_busy, done_evt, m_code_rd}, 0);
      end
    end

    // busy from the clock after the start to the done_evt clock
    if (active && cycle >= start_cycle + 2 && !done_evt &&
        !(aborting && cycle >= abort_cycle + 2)) begin
      checks++;
      if (!stat_busy) fail("stat_busy low during a search");
    end else if (!active) begin
      checks++;
      if (stat_busy) fail("stat_busy high with no search");
    end

    // the clock after done_evt, unless a start came in the done_evt clock
    if (post_check_at == cycle && !(active && start_cycle == done_cycle)) begin
      check64("stat_busy after done", stat_busy, 0);
      check64("stat_state after done", stat_state, 0);
      check64("done_evt lasts one clock", done_evt, 0);
      check_wide("status and results hold after done", status_rest(), post_status);
      check64("stat_refused holds after done", stat_refused, post_refused);
      check64("res_clocks holds after done", res_clocks, post_clocks);
    end

    if (aborting && active && cycle == abort_cycle + 2 && !done_evt) fail("no done_evt after the abort");

    // code port
    if (m_code_rd && (!active || (aborting && cycle > abort_cycle + 1)) && code_state == 0)
      fail("code read while idle or after an abort");

    // capture writes
    if (cap_we) begin
      if (!active || (aborting && cycle > abort_cycle + 2)) fail("capture write while idle");
      else if (capture_index < 0 || !cap_known[capture_index]) fail("capture write outside a capture");
      else begin
        checks++;
        if (cap_addr >= WORDS) fail($sformatf("capture write to word %0d", cap_addr));
        else begin
          if (capture_written[cap_addr]) fail($sformatf("capture word %0d written twice", cap_addr));
          capture_written[cap_addr] = 1;
          search_written[cap_addr] = 1;
          capture_words++;
          check64($sformatf("capture %0d word %0d", capture_index, cap_addr), cap_wdata,
                  exp_word[capture_index*1024+cap_addr]);
        end
        check64("stat_state in a capture", stat_state,
                cap_dwell_e[capture_index] ? `MW_ACQ_DWELL : `MW_ACQ_CAPTURE);
        check64("stat_attempts in a capture", stat_attempts, cap_attempt_e[capture_index]);
        if (search_rd) fail("capture write and search read in one clock");
      end
    end
    if (cap_done && active && !aborting) begin
      check64("words of a capture", capture_words, WORDS);
      check64("cap_tick", cap_tick, cap_tick_e[capture_index]);
      check64("cap_carr_aid", cap_carr_aid, cap_carr_e[capture_index]);
      check64("cap_code_aid", cap_code_aid, cap_code_e[capture_index]);
      if (cap_dwell_e[capture_index]) check64("cap_start_count (M)", cap_start_count,
                                              cap_count_e[capture_index]);
    end

    // capture reads
    if (search_rd && active) begin
      checks++;
      if (search_addr >= WORDS || !search_written[search_addr])
        fail($sformatf("search reads capture word %0d before this search wrote it", search_addr));
    end

    // correlator dumps
    if (dump_valid) begin
      if (!active || (aborting && cycle > abort_cycle + 2)) fail("dump while idle");
      else if (exp_dump.size() == 0 || exp_dump[0].sid != sid) fail("dump not expected");
      else begin
        dump_t e;
        logic [2*ACC_W-1:0] sum;
        int bad;
        e = exp_dump.pop_front();
        dumps_seen++;
        if (dump_ms_first) dump_ms = 0;
        else dump_ms++;
        if (pass_taken.size() == 0) fail("dump of no pass");
        else begin
          check64("dump clock after its pass is taken", cycle - 1 - pass_taken[0],
                  129 + 2046 * (dump_ms + 1));
          if (dump_ms_last) void'(pass_taken.pop_front());
        end
        check64($sformatf("dump %0d attributes (k0 tag first last main msf msl)", dumps_seen), {
                dump_k0, dump_tag, dump_first, dump_last, dump_main, dump_ms_first, dump_ms_last}, {
                e.k0, e.tag, e.first, e.last, e.main, e.ms_first, e.ms_last});
        bad = 0;
        for (int j = 0; j < TAPS; j++) begin
          sum = exp_sums.pop_front();
          if (dump_sums[2*ACC_W*j+:2*ACC_W] !== sum && bad < 4) begin
            bad++;
            fail($sformatf("dump %0d correlator %0d: A %0d B %0d, expected A %0d B %0d", dumps_seen, j,
                           $signed(dump_sums[2*ACC_W*j+:ACC_W]),
                           $signed(dump_sums[2*ACC_W*j+ACC_W+:ACC_W]), $signed(sum[ACC_W-1:0]),
                           $signed(sum[2*ACC_W-1:ACC_W])));
          end
        end
        checks++;
        check64("stat_state in a pass", stat_state, e.main ? `MW_ACQ_SEARCH : `MW_ACQ_DWELL);
      end
    end

    // bin maxima
    if (max_valid) begin
      if (!active || (aborting && cycle > abort_cycle + 2)) fail("bin maximum while idle");
      else if (exp_max.size() == 0 || exp_max[0].sid != sid) fail("bin maximum not expected");
      else begin
        max_t e;
        e = exp_max.pop_front();
        check64($sformatf("bin maximum phase %0d (tap phase value tag main end)", e.phase), {
                max_tap, max_phase, max_value, max_tag, max_main, max_end}, {
                e.tap, e.phase, e.value, e.tag, e.main, e.last});
        if (max_end && !max_main) dwell_end_seen = 1;
      end
    end

    // peak tracker and noise sum
    if (peak_done) begin
      if (!active || (aborting && cycle > abort_cycle + 2)) fail("peak result while idle");
      else if (exp_peak.size() == 0 || exp_peak[0].sid != sid) fail("peak result not expected");
      else begin
        peak_t e;
        e = exp_peak.pop_front();
        check64("clocks from the first pass to the final peak", cycle - 1 - main_first_pass,
                GROUPS * BINS * (TAPS + SAMPLES) + 134 + (GROUPS < 16 ? 2 : 0));
        check64("peak P", peak_value, e.value);
        check64("peak phase", peak_phase, e.phase);
        check64("peak bin", peak_bin, e.bin);
        check64("second peak Q", second_value, e.second);
        check64("noise sum", noise_sum, e.noise);
      end
    end

    // handover record, issued or dropped
    if (m_ho_valid || ho_drop_evt != 0) begin
      if (!active || (aborting && cycle > abort_cycle + 1)) fail("handover while idle or after an abort");
      else if (exp_ho.size() == 0 || exp_ho[0].sid != sid) fail("handover not expected");
      else begin
        ho_t e;
        e = exp_ho.pop_front();
        last_ho = e;
        last_ho_valid = 1;
        check64("m_ho_valid (0 for a dropped handover)", m_ho_valid, !e.dropped);
        check64("ho_drop_evt", ho_drop_evt, e.dropped ? (1 << e.ch) : 0);
        if (e.dropped) drops_seen++;
        else handovers_seen++;
        check64("m_ho_ch", m_ho_ch, e.ch);
        check64("m_ho_carr", m_ho_carr, e.carr);
        check64("m_ho_code", m_ho_code, e.code);
        check64("m_ho_chip", m_ho_chip, e.chip);
        check64("m_ho_frac", m_ho_frac, e.frac);
        check64("m_ho_tx_tick", m_ho_tx_tick, e.tx_tick);
        check64("m_ho_tick", m_ho_tick, e.start_tick);
      end
    end

    // done, after the handover of its clock
    if (done_evt) begin
      if (!active) fail("done_evt with no search running");
      else begin
        done_cycle = cycle - 1;
        if (aborting) check64("done_evt in the clock after the abort", done_cycle, abort_cycle + 1);
        else if (res_e[sid][12] != 0 || res_e[sid][16] != 0)
          check64("done_evt clocks after the handover sample", done_cycle - ho_sample_clock, 29);
        else if (res_e[sid][17] != 0)
          check64("done_evt clocks after a failing handover sample", done_cycle - ho_sample_clock,
                  1);
        check_result();
        post_check_at = cycle + 1;
        post_status = status_rest();
        post_refused = stat_refused;
        post_clocks = res_clocks;
        active = 0;
        if (deferred_sid != 0) begin
          begin_search(deferred_sid, deferred_cycle);
          deferred_sid = 0;
        end
      end
    end
    if (deferred_sid != 0 && cycle > deferred_cycle)
      $fatal(1, "done_evt did not come in the clock of the start planned for it");

    // passes, and the dumps at their stated clocks
    if (pass_valid && pass_ready && active) begin
      pass_taken.push_back(cycle - 1);
      if (pass_main && pass_first && pass_k0 == 0) main_first_pass = cycle - 1;
    end

    // stat_detected from the passing dwell decision to the handover sample, and cleared in the
    // clock after a handover sample that fails, where a further attempt is counted
    if (ho_verdict != 0 && active && cycle - 1 == ho_sample_clock)
      check64("stat_detected in the clock of the handover sample", stat_detected, 1);
    if (ho_verdict != 0 && active && cycle - 1 == ho_sample_clock + 1) begin
      check64("stat_detected in the clock after the handover sample", stat_detected,
              ho_verdict == HANDOVER_PASSES);
      if (ho_verdict == HANDOVER_FAILS)
        check64("stat_attempts in the clock after a failing handover sample", stat_attempts,
                ho_attempts);
      ho_verdict = 0;
    end

    // capture requests; with the stream running on, the plan has already named the first sample
    if (cap_req) begin
      if (capture_due >= 0) begin
        check64("capture request before the sample that the model starts the capture with", next_n,
                capture_due);
        capture_due = -1;
      end else begin
        capreq_pending++;
        capreq_n = next_n;
      end
    end
  endtask

  // arbiter stand-in: the request is held until rvalid, which comes 1 to 15 clocks after it
  task automatic respond();
    m_code_rvalid <= 0;
    if (!rst_n) begin
      code_state = 0;
      return;
    end
    case (code_state)
      0:
      if (m_code_rd) begin
        code_addr = m_code_addr;
        code_delay = code_slow ? 14 : $urandom_range(14, 0);
        checks++;
        if (m_code_addr < 32 * search_ch || m_code_addr >= 32 * search_ch + 32)
          fail($sformatf("code read of address %0d for channel %0d", m_code_addr, search_ch));
        else begin
          if (code_read_mask[m_code_addr%32]) fail($sformatf("code word %0d read twice", m_code_addr % 32));
          code_read_mask[m_code_addr%32] = 1;
          code_reads++;
        end
        code_state = 1;
      end
      1: begin
        if (!m_code_rd || m_code_addr != code_addr) fail("code request dropped or changed before rvalid");
      end
      2: begin
        if (!m_code_rd || m_code_addr != code_addr) fail("code request not held in the rvalid clock");
        code_state = 0;
      end
      default: ;
    endcase
    if (code_state == 1) begin
      if (code_delay == 0) begin
        m_code_rvalid <= 1;
        m_code_rdata  <= code_ram[code_addr];
        code_state = 2;
      end else code_delay--;
    end
  endtask

  // one sample of the stream in this clock, or the aid words due before it
  task automatic issue_sample(output int issued);
    issued = 0;
    if (next_n >= sample_count) $fatal(1, "plan runs past the sample stream");
    if (aid_ptr < aid_count && aid_index[aid_ptr] < next_n) $fatal(1, "aid event %0d passed", aid_ptr);
    if (aid_ptr < aid_count && aid_index[aid_ptr] == next_n && aid_with[aid_ptr] == 0) begin
      aid_valid <= 1;
      carr_aid <= aid_carr[aid_ptr];
      code_aid <= aid_code[aid_ptr];
      aid_ptr++;
      return;
    end
    if (capture_due == next_n)
      fail($sformatf("no capture request before sample %0d, which begins the capture in the model",
                     next_n));
    smp_valid <= 1;
    smp_data <= samples[next_n];
    last_sample_cycle = cycle;
    tick <= tick_of(next_n);
    if (ho_armed) begin
      ho_sample_clock = cycle;
      ho_armed = 0;
      if (step_armed) begin
        time_step(step_armed_ticks);
        step_armed = 0;
      end
    end
    sampled_now = 1;
    if (aid_ptr < aid_count && aid_index[aid_ptr] == next_n) begin
      aid_valid <= 1;
      carr_aid <= aid_carr[aid_ptr];
      code_aid <= aid_code[aid_ptr];
      aid_ptr++;
    end
    last_n = next_n;
    lag = 0;
    next_n++;
    issued = 1;
  endtask

  // an aid event of its own clock, sent while a strict stream waits for its next sample
  task automatic issue_aid_early();
    if (aid_ptr < aid_count && aid_index[aid_ptr] == next_n && aid_with[aid_ptr] == 0) begin
      aid_valid <= 1;
      carr_aid <= aid_carr[aid_ptr];
      code_aid <= aid_code[aid_ptr];
      aid_ptr++;
    end
  endtask

  task automatic open_capture();
    capture_index++;
    capture_words = 0;
    capture_written = 0;
    dwell_end_seen = 0;
    if (capture_index >= MAX_CAPTURES || !cap_known[capture_index])
      $fatal(1, "no expected capture %0d", capture_index);
    checks++;
    if (cap_sid[capture_index] != sid) fail("capture belongs to another search");
  endtask

  // host start, enable bit low or code write, one clock each
  task automatic touch(input int kind, input logic [63:0] where);
    if (kind & TOUCH_START) begin
      host_start_valid <= 1;
      host_start_ch <= where[3:0];
    end
    if (kind & TOUCH_ENABLE) ch_enable <= ~(`MW_NCH'(1) << where[3:0]);
    if (kind & TOUCH_CODE) begin
      host_code_wr <= 1;
      host_code_addr <= where[8:0];
    end
  endtask

  task automatic time_step(input logic [`MW_STEP_W-1:0] ticks);
    tstep_stb <= 1;
    tstep_ticks <= ticks;
    shift_pending = shift_pending + TICK_W'(signed'(ticks));
  endtask

  task automatic next_step();
    pc++;
    step_state = 0;
    step_cycle = cycle;
  endtask

  task automatic begin_search(input int which, input longint at);
    active = 1;
    sid = which;
    search_ch = cfg_ch;
    start_cycle = at;
    clear_check_at = at + 2;
    pass_taken.delete();
    aborting = 0;
    dumps_seen = 0;
    handovers_seen = 0;
    drops_seen = 0;
    dwell_end_seen = 0;
    code_reads = 0;
    code_read_mask = 0;
    search_written = 0;
    if (which >= MAX_SEARCHES) $fatal(1, "search %0d out of range", which);
  endtask

  task automatic step();
    logic [63:0] a[8];
    int took;
    for (int k = 0; k < 8; k++) a[k] = plan_arg[pc][k];
    if (cycle - step_cycle > STEP_LIMIT)
      $fatal(1, "watchdog: plan step %0d (operation %0d) still waiting after %0d clocks", pc,
             plan_op[pc], STEP_LIMIT);
    case (plan_op[pc])
      OP_CFG: begin
        cfg_ch <= a[0][3:0];
        cfg_scale <= a[1][2:0];
        cfg_attempts <= a[2][2:0];
        cfg_handover <= a[3][0];
        cfg_if <= a[4][31:0];
        cfg_dopp <= a[5][31:0];
        cfg_ratio <= a[6][15:0];
        cfg_dwell <= a[7][15:0];
        next_step();
      end
      OP_CADENCE: begin
        cadence = int'(a[0]);
        strict = int'(a[1]);
        next_step();
      end
      OP_SEND: begin
        // a[1]: clocks from the sample before to the first one, 0 for the cadence
        if (step_state == 0) begin
          send_left = int'(a[0]);
          gap_left = 0;
          spacing = a[1] != 0 ? int'(a[1]) : cadence;
          step_state = 1;
        end
        if (strict) begin
          if (cycle - last_sample_cycle >= spacing) begin
            // a[2]: the model knows the spacing of the first sample, so it must not come late
            if (send_left == int'(a[0]) && a[2] != 0 && cycle - last_sample_cycle != spacing)
              $fatal(1, "stimulus: step %0d sends sample %0d after %0d clocks, not %0d", pc, next_n,
                     cycle - last_sample_cycle, spacing);
            issue_sample(took);
            if (took) begin
              send_left--;
              spacing = cadence;
            end
          end else issue_aid_early();
        end else if (gap_left > 0) gap_left--;
        else begin
          issue_sample(took);
          if (took) begin
            send_left--;
            gap_left = cadence == 0 ? $urandom_range(3, 0) : cadence - 1;
          end
        end
        if (send_left == 0) next_step();
      end
      OP_START: begin
        acq_start <= 1;
        if (a[0] != 0 && active && aborting && cycle == abort_cycle + 1) begin
          // a start in the done_evt clock of an abort is taken once that search is checked
          deferred_sid = int'(a[1]);
          deferred_cycle = cycle;
        end else if (a[0] != 0) begin
          if (active) $fatal(1, "plan starts a search while one runs");
          begin_search(int'(a[1]), cycle);
        end else begin
          refused_check_at = cycle + 2;
          refused_idle = !active;
        end
        next_step();
      end
      OP_CAPTURE: begin
        // a[0] ON_TIME: the stream runs on, and the capture begins a[1] samples later
        if (a[0] == ON_TIME) begin
          if (capreq_pending > 0) begin
            check64("capture request before the sample that the model starts the capture with",
                    capreq_n, next_n + int'(a[1]));
            capreq_pending--;
          end else capture_due = next_n + int'(a[1]);
          open_capture();
          next_step();
        end else if (capreq_pending > 0) begin
          checks++;
          if (capreq_n != next_n)
            fail($sformatf("capture began at sample %0d, the model expects it at %0d", capreq_n,
                           next_n));
          capreq_pending--;
          open_capture();
          next_step();
        end
      end
      OP_DWELL_END: begin
        // a[0] ON_TIME: the next sample is the handover sample, with the stream running on
        if (a[0] == ON_TIME) begin
          checks++;
          if (!dwell_end_seen) fail("the dwell has not ended before the model's handover sample");
          ho_armed = 1;
          ho_verdict = int'(a[1]);
          ho_attempts = int'(a[2]);
          next_step();
        end else if (step_state == 0 && dwell_end_seen) begin
          step_state = 1;
          wait_left = SETTLE;
        end else if (step_state == 1) begin
          if (wait_left == 0) begin
            ho_armed = 1;
            next_step();
          end else wait_left--;
        end
      end
      OP_DONE: if (a[0] < MAX_SEARCHES && checked[a[0]]) next_step();
      OP_STEP: begin
        // a time step now, with the handover sample, or a[2] clocks after it
        if (a[0] == STEP_NOW) begin
          time_step(a[1][`MW_STEP_W-1:0]);
          next_step();
        end else if (a[0] == STEP_WITH_SAMPLE) begin
          step_armed = 1;
          step_armed_ticks = a[1][`MW_STEP_W-1:0];
          next_step();
        end else if (cycle == ho_sample_clock + longint'(a[2])) begin
          time_step(a[1][`MW_STEP_W-1:0]);
          next_step();
        end else if (cycle > ho_sample_clock + longint'(a[2])) $fatal(1, "plan misses the step clock");
      end
      OP_TOUCH: begin
        touch(int'(a[0]), a[1]);
        next_step();
      end
      OP_AT_DONE: begin
        // commands in the clock of done_evt, 29 clocks after the handover sample, or a[2] before
        if (cycle == ho_sample_clock + 29 - longint'(a[2])) begin
          touch(int'(a[0]), a[3]);
          if (a[0] & 1) begin
            acq_start <= 1;
            if (a[1] != 0) begin
              deferred_sid = int'(a[1]);
              deferred_cycle = cycle;
            end
          end
          if (a[0] & 2) acq_abort <= 1;
          next_step();
        end else if (cycle > ho_sample_clock + 29 - longint'(a[2]))
          $fatal(1, "plan misses the done_evt clock");
      end
      OP_ABORT: begin
        acq_abort <= 1;
        if (code_slow && active && code_state == 0) $fatal(1, "stimulus: no code read in flight at the abort");
        if (active) begin
          aborting = 1;
          abort_cycle = cycle;
        end
        next_step();
      end
      OP_START_ABORT: begin
        acq_abort <= 1;
        acq_start <= 1;
        if (active) begin
          aborting = 1;
          abort_cycle = cycle;
        end
        next_step();
      end
      OP_WAIT: begin
        if (step_state == 0) begin
          wait_left = int'(a[0]);
          step_state = 1;
        end
        if (wait_left == 0) next_step();
        else wait_left--;
      end
      OP_WAIT_DUMPS: if (dumps_seen >= int'(a[0])) next_step();
      OP_RESET: begin
        if (step_state == 0) begin
          reset_left = int'(a[0]);
          step_state = 1;
          if (active) flush_search(sid);
          active = 0;
          aborting = 0;
          last_ho_valid = 0;
          deferred_sid = 0;
          post_check_at = -1;
          capreq_pending = 0;
          capture_due = -1;
        end
        if (reset_left > 0) begin
          rst_n <= 0;
          reset_left--;
        end else begin
          rst_n <= 1;
          reset_check_at = cycle + 1;
          if (a[1] != 0) begin
            acq_start <= 1;
            begin_search(int'(a[1]), cycle);
          end
          next_step();
        end
      end
      OP_IDLE_CHECK: begin
        if (step_state == 0) begin
          wait_left = int'(a[0]);
          step_state = 1;
        end else begin
          if (step_state == 3) begin
            check_wide("idle: status unchanged", status_word(), snapshot);
            check64("idle: nothing runs", {stat_busy, done_evt, m_code_rd, cap_we, dump_valid,
                                           max_valid}, 0);
          end else if (step_state == 2) begin
            snapshot = status_word();
            step_state = 3;
          end else step_state++;
          if (wait_left == 0) next_step();
          else wait_left--;
        end
      end
      default: $fatal(1, "plan step %0d: unknown operation %0d", pc, plan_op[pc]);
    endcase
  endtask

  initial begin
    load_files();
    while (pc < plan_count) begin
      @(posedge clk);
      cycle++;
      sampled_now = 0;
      tick_shift = tick_shift + shift_pending;
      shift_pending = 0;
      smp_valid <= 0;
      tstep_stb <= 0;
      aid_valid <= 0;
      acq_start <= 0;
      acq_abort <= 0;
      host_start_valid <= 0;
      host_code_wr <= 0;
      ch_enable <= '1;
      monitor();
      respond();
      if (cycle > TEST_LIMIT) $fatal(1, "watchdog: test still running after %0d clocks", TEST_LIMIT);
      step();

      // the tick follows the samples, at most four clocks past the last one
      if (!sampled_now) begin
        if (lag < 4) lag++;
        tick <= tick_of(last_n) + TICK_W'(lag);
      end
    end
    repeat (20) begin
      @(posedge clk);
      cycle++;
      monitor();
    end
    if (active) $fatal(1, "plan ended with a search running");
    if (exp_dump.size() != 0 || exp_max.size() != 0 || exp_peak.size() != 0 || exp_ho.size() != 0)
      $fatal(1, "expected records left over");
    if (errors != 0 || checks == 0) $fatal(1, "%0d errors in %0d checks", errors, checks);
    $display("%0d checks, %0d searches, %0d clocks", checks, results_checked, cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
