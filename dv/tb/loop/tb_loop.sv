`include "mw_defs.vh"

module tb_loop;

  localparam NCH = `MW_NCH;
  localparam MAX_EVENTS = 1 << 16;
  localparam NARG = 13;

  localparam EV_DUMP = 1;
  localparam EV_GEN = 2;
  localparam EV_RESET = 3;
  localparam EV_CONFIG = 4;
  localparam EV_END = 5;
  localparam EV_GEN_AT_ACK = 6;

  localparam OUT_UPDATE = 0;
  localparam OUT_RECORD = 1;

  logic clk = 0;
  always #5 clk = ~clk;

  string out_dir;
  int event_count;
  int ev_cycle[MAX_EVENTS];
  int ev_kind[MAX_EVENTS];
  logic [63:0] ev_arg[MAX_EVENTS][NARG];
  int end_cycle = 0;

  typedef struct {
    int kind;
    int ch;
    logic [63:0] value[12];
  } record_t;
  record_t expected[$];
  record_t observed[$];

  int checks = 0;
  int errors = 0;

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
  logic [`MW_GAIN_W-1:0] cfg_pll_k1 = 0;
  logic [`MW_GAIN_W-1:0] cfg_pll_k2 = 0;
  logic [`MW_GAIN_W-1:0] cfg_pll_k3 = 0;
  logic [`MW_GAIN_W-1:0] cfg_fll_k1 = 0;
  logic [`MW_GAIN_W-1:0] cfg_fll_k2 = 0;
  logic [`MW_GAIN_W-1:0] cfg_dll_k = 0;
  logic [31:0] cfg_lock = 0;
  logic [31:0] cfg_cn0 = 0;
  logic [NCH-1:0] cfg_nav_raw = 0;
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
      .cfg_pll_k1      (cfg_pll_k1),
      .cfg_pll_k2      (cfg_pll_k2),
      .cfg_pll_k3      (cfg_pll_k3),
      .cfg_fll_k1      (cfg_fll_k1),
      .cfg_fll_k2      (cfg_fll_k2),
      .cfg_dll_k       (cfg_dll_k),
      .cfg_lock        (cfg_lock),
      .cfg_cn0         (cfg_cn0),
      .cfg_nav_raw     (cfg_nav_raw),
      .m_rec_valid     (m_rec_valid),
      .m_rec_first     (m_rec_first),
      .m_rec_data      (m_rec_data),
      .ch_lock         (ch_lock),
      .ch_fll          (ch_fll),
      .ch_bitsync      (ch_bitsync),
      .ch_cn0          (ch_cn0),
      .lock_lost_evt   (lock_lost_evt)
  );

  task automatic load_files();
    int fd;
    int code;
    record_t entry;
    if (!$value$plusargs("out=%s", out_dir)) $fatal(1, "no +out=DIR");

    fd = $fopen({out_dir, "/events.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/events.txt", out_dir);
    event_count = 0;
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%d %d", ev_cycle[event_count], ev_kind[event_count]);
      if (code <= 0) break;
      if (code != 2) $fatal(1, "events.txt: unparsed line after event %0d", event_count);
      for (int i = 0; i < NARG; i++) begin
        code = $fscanf(fd, " %h", ev_arg[event_count][i]);
        if (code != 1) $fatal(1, "events.txt: short line at event %0d", event_count);
      end
      if (ev_kind[event_count] == EV_END) end_cycle = ev_cycle[event_count];
      event_count++;
      if (event_count >= MAX_EVENTS) $fatal(1, "too many events");
    end
    $fclose(fd);
    if (end_cycle == 0) $fatal(1, "events.txt has no end event");

    fd = $fopen({out_dir, "/expected.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/expected.txt", out_dir);
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%d %d", entry.kind, entry.ch);
      if (code <= 0) break;
      if (code != 2) $fatal(1, "expected.txt: unparsed line");
      for (int i = 0; i < 12; i++) begin
        code = $fscanf(fd, " %h", entry.value[i]);
        if (code != 1) $fatal(1, "expected.txt: short line");
      end
      expected.push_back(entry);
    end
    $fclose(fd);
  endtask

  // dump registers as the bank holds them, read through a registered mux
  logic [`MW_ACC_W-1:0] reg_ie[NCH];
  logic [`MW_ACC_W-1:0] reg_qe[NCH];
  logic [`MW_ACC_W-1:0] reg_ip[NCH];
  logic [`MW_ACC_W-1:0] reg_qp[NCH];
  logic [`MW_ACC_W-1:0] reg_il[NCH];
  logic [`MW_ACC_W-1:0] reg_ql[NCH];
  logic [`MW_TICK_W-1:0] reg_tx[NCH];
  logic [`MW_GEN_W-1:0] reg_gen[NCH];
  logic reg_first[NCH];
  logic [`MW_NCO_W-1:0] reg_init_carr[NCH];
  logic [`MW_NCO_W-1:0] reg_init_code[NCH];

  int cycle = 0;
  int next_event = 0;
  int reset_left = 0;
  bit stimulus_done = 0;
  int overruns = 0;
  logic [NCH-1:0] gen_at_ack_armed = 0;
  logic [`MW_GEN_W-1:0] gen_at_ack_value[NCH];

  always @(posedge clk) begin
    logic [NCH-1:0] pending_next;
    cycle <= cycle + 1;
    pending_next = dump_pending;
    if (m_dump_ack && rst_n) begin
      pending_next[m_dump_sel] = 0;

      // a restart right after the engine took the dump makes its result stale
      if (gen_at_ack_armed[m_dump_sel]) begin
        ch_gen[m_dump_sel*`MW_GEN_W+:`MW_GEN_W] <= gen_at_ack_value[m_dump_sel];
        gen_at_ack_armed[m_dump_sel] = 0;
      end
    end
    while (next_event < event_count && ev_cycle[next_event] == cycle + 1) begin
      logic [63:0] a[NARG];
      a = ev_arg[next_event];
      case (ev_kind[next_event])
        EV_DUMP: begin
          if (pending_next[a[0]]) overruns++;
          pending_next[a[0]] = 1;
          reg_gen[a[0]] <= a[1];
          reg_first[a[0]] <= a[2];
          reg_ie[a[0]] <= a[3];
          reg_qe[a[0]] <= a[4];
          reg_ip[a[0]] <= a[5];
          reg_qp[a[0]] <= a[6];
          reg_il[a[0]] <= a[7];
          reg_ql[a[0]] <= a[8];
          reg_tx[a[0]] <= a[9];
          reg_init_carr[a[0]] <= a[10];
          reg_init_code[a[0]] <= a[11];
        end
        EV_GEN:  ch_gen[a[0]*`MW_GEN_W+:`MW_GEN_W] <= a[1];
        EV_GEN_AT_ACK: begin
          gen_at_ack_armed[a[0]] = 1;
          gen_at_ack_value[a[0]] = a[1];
        end
        EV_RESET: begin
          reset_left   = a[0];
          pending_next = 0;
          ch_gen <= 0;
          gen_at_ack_armed = 0;
        end
        EV_CONFIG: begin
          cfg_pll_k1 <= a[0];
          cfg_pll_k2 <= a[1];
          cfg_pll_k3 <= a[2];
          cfg_fll_k1 <= a[3];
          cfg_fll_k2 <= a[4];
          cfg_dll_k <= a[5];
          cfg_lock <= a[6];
          cfg_cn0 <= a[7];
          cfg_nav_raw <= a[8];
        end
        EV_END:  stimulus_done = 1;
        default: $fatal(1, "unknown event kind %0d", ev_kind[next_event]);
      endcase
      next_event++;
    end
    if (reset_left > 0) begin
      rst_n <= 0;
      reset_left--;
      pending_next = 0;
    end else rst_n <= 1;
    dump_pending <= pending_next;

    m_dump_ie <= reg_ie[m_dump_sel];
    m_dump_qe <= reg_qe[m_dump_sel];
    m_dump_ip <= reg_ip[m_dump_sel];
    m_dump_qp <= reg_qp[m_dump_sel];
    m_dump_il <= reg_il[m_dump_sel];
    m_dump_ql <= reg_ql[m_dump_sel];
    m_dump_tx_tick <= reg_tx[m_dump_sel];
    m_dump_gen <= reg_gen[m_dump_sel];
    m_dump_first <= reg_first[m_dump_sel];
    m_dump_init_carr <= reg_init_carr[m_dump_sel];
    m_dump_init_code <= reg_init_code[m_dump_sel];
  end

  // status outputs read 0 while a channel's generation differs from its stored state's
  logic [NCH-1:0] stored_valid = 0;
  logic [`MW_GEN_W-1:0] stored_gen[NCH];
  logic [NCH*`MW_GEN_W-1:0] gen_1 = 0;
  logic [NCH-1:0] commit_1 = 0;
  logic rst_1 = 0;
  int zero_checks = 0;

  always @(posedge clk) begin
    if (rst_n && rst_1) begin
      for (int c = 0; c < NCH; c++) begin
        if (!stored_valid[c] || ch_gen[c*`MW_GEN_W+:`MW_GEN_W] != stored_gen[c]) begin
          zero_checks++;
          if (ch_lock[c] || ch_fll[c] || ch_bitsync[c] || ch_cn0[c*`MW_CN0_W+:`MW_CN0_W] != 0) begin
            errors++;
            if (errors < 40)
              $display(
                  "ERROR: cycle %0d channel %0d status not zero with a stale or unseeded state",
                  cycle,
                  c
              );
          end
        end
      end
    end
    commit_1 <= 0;
    if (!rst_n) stored_valid <= 0;
    else if (m_upd_valid) begin
      stored_valid[m_upd_ch] <= 1;
      stored_gen[m_upd_ch] <= m_upd_gen;
      commit_1[m_upd_ch] <= 1;
    end
    gen_1 <= ch_gen;
    rst_1 <= rst_n;
  end

  // service schedule of the chapter, clock by clock: idle clocks, selection, capture, commit at
  // capture + 215, records and state write-back, and the next idle clock
  localparam ST_IDLE = 0;
  localparam ST_SELECT = 1;
  localparam ST_CAPTURE = 2;
  localparam ST_PROCESS = 3;
  localparam ST_WRITE_BACK = 4;
  localparam COMMIT_DELAY = 215;
  localparam WRITE_BACK = 21;
  int st = ST_IDLE;
  int st_ch = 0;
  int st_search = 0;
  int st_commit = 0;
  int st_left = 0;
  logic [`MW_GEN_W-1:0] st_gen = 0;
  logic [`MW_CH_W-1:0] sel_1 = 0;
  logic rst_sched_1 = 0;
  int schedule_checks = 0;

  task automatic schedule_error(string what);
    errors++;
    if (errors < 40) $display("ERROR: cycle %0d schedule: %s", cycle, what);
  endtask

  task automatic idle_clock();
    if (m_dump_ack || m_upd_valid || m_rec_valid) schedule_error("output in an idle clock");
    if (dump_pending != 0) begin
      for (int k = 0; k < NCH; k++) begin
        if (dump_pending[(st_search+k)%NCH]) begin
          st_ch = (st_search + k) % NCH;
          break;
        end
      end
      st_search = (st_ch + 1) % NCH;
      st = ST_SELECT;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      st = ST_IDLE;
      st_search = 0;
    end else begin
      schedule_checks++;
      if (!rst_sched_1 && m_dump_sel != 0) schedule_error("m_dump_sel not 0 after reset");
      if (st != ST_SELECT && rst_sched_1 && m_dump_sel != sel_1) schedule_error("m_dump_sel moved");
      case (st)
        ST_IDLE: idle_clock();
        ST_SELECT: begin
          if (m_dump_sel != st_ch || m_dump_ack || m_upd_valid || m_rec_valid)
            schedule_error($sformatf(
                           "selection of channel %0d expected, m_dump_sel %0d", st_ch, m_dump_sel));
          st = ST_CAPTURE;
        end
        ST_CAPTURE: begin
          if (!m_dump_ack || m_dump_sel != st_ch) schedule_error("capture expected");
          if (m_dump_gen != ch_gen[st_ch*`MW_GEN_W+:`MW_GEN_W]) st = ST_IDLE;
          else begin
            st_gen = m_dump_gen;
            st_commit = cycle + COMMIT_DELAY;
            st = ST_PROCESS;
          end
        end
        ST_PROCESS: begin
          if (m_dump_ack || m_rec_valid) schedule_error("capture or record during processing");
          if (cycle < st_commit) begin
            if (m_upd_valid) schedule_error("update before the commit clock");
          end else begin
            if (m_upd_valid !== (ch_gen[st_ch*`MW_GEN_W+:`MW_GEN_W] == st_gen) ||
                (m_upd_valid && m_upd_ch != st_ch))
              schedule_error("commit clock");
            st = m_upd_valid ? ST_WRITE_BACK : ST_IDLE;
            st_left = 0;
          end
        end
        default: begin
          // write-back clocks, with the record from the first of them
          if (cycle == st_commit + 1 && m_rec_valid) begin
            if (!m_rec_first) schedule_error("record without its header");
            st_left = m_rec_data[19:16];
          end
          if (st_left > 0) begin
            if (!m_rec_valid || (m_rec_first && cycle != st_commit + 1))
              schedule_error("record word");
            st_left--;
          end else if (m_rec_valid) schedule_error("record word out of place");
          if (m_dump_ack || m_upd_valid) schedule_error("capture or update during the write-back");
          if (cycle == st_commit + WRITE_BACK) st = ST_IDLE;
        end
      endcase
    end
    sel_1 <= m_dump_sel;
    rst_sched_1 <= rst_n;
  end

  // update, status and record monitor
  int last_ack_ch = 0;
  int last_ack_cycle = 0;
  int search_start = 0;
  logic [NCH-1:0] pending_1 = 0;
  logic [NCH-1:0] pending_2 = 0;
  record_t record_open;
  int record_words = 0;
  bit status_due = 0;
  record_t status_entry;
  int worst_service = 0;
  int record_left = 0;
  int last_commit_cycle = -10;

  always @(posedge clk) begin
    if (status_due) begin
      status_entry.value[3] = ch_lock[status_entry.ch];
      status_entry.value[4] = ch_fll[status_entry.ch];
      status_entry.value[5] = ch_bitsync[status_entry.ch];
      status_entry.value[6] = ch_cn0[status_entry.ch*`MW_CN0_W+:`MW_CN0_W];
      observed.push_back(status_entry);
      status_due = 0;
    end
    if (!rst_n) search_start = 0;
    if (rst_n) begin
      if (m_dump_ack) begin
        if (!dump_pending[m_dump_sel]) begin
          errors++;
          $display("ERROR: cycle %0d ack of channel %0d with no dump pending", cycle, m_dump_sel);
        end

        last_ack_ch = m_dump_sel;
        last_ack_cycle = cycle;
      end
      if (m_upd_valid) begin
        record_t entry;
        entry.kind = OUT_UPDATE;
        entry.ch = m_upd_ch;
        entry.value = '{default: 0};
        entry.value[0] = m_upd_gen;
        entry.value[1] = m_upd_carr;
        entry.value[2] = m_upd_code;
        entry.value[7] = lock_lost_evt[m_upd_ch];
        if (lock_lost_evt & ~(NCH'(1) << m_upd_ch)) begin
          errors++;
          $display("ERROR: cycle %0d lock_lost_evt %h with an update of channel %0d", cycle,
                   lock_lost_evt, m_upd_ch);
        end
        if (m_upd_ch != last_ack_ch) begin
          errors++;
          $display("ERROR: cycle %0d update of channel %0d during the service of channel %0d",
                   cycle, m_upd_ch, last_ack_ch);
        end
        status_entry = entry;
        status_due   = 1;
      end else if (lock_lost_evt != 0) begin
        errors++;
        $display("ERROR: cycle %0d lock_lost_evt without an update", cycle);
      end
      if (m_upd_valid || m_rec_valid) begin
        if (cycle - last_ack_cycle > worst_service) worst_service = cycle - last_ack_cycle;
      end
      // records: from the clock after the commit, one word a clock with no gap
      if (m_rec_valid && m_rec_first) begin
        checks++;
        if (record_left != 0 || cycle != last_commit_cycle + 1 || m_rec_data[31:28] == 0) begin
          errors++;
          $display("ERROR: cycle %0d record header %h, %0d words left, commit in cycle %0d", cycle,
                   m_rec_data, record_left, last_commit_cycle);
        end
        record_left = m_rec_data[19:16] - 1;
      end else if (m_rec_valid) begin
        if (record_left == 0) begin
          errors++;
          $display("ERROR: cycle %0d record word beyond the header's length", cycle);
        end else record_left--;
      end else if (record_left != 0) begin
        errors++;
        $display("ERROR: cycle %0d gap in a record with %0d words left", cycle, record_left);
        record_left = 0;
      end
      if (m_upd_valid) last_commit_cycle = cycle;
      if (m_rec_valid) begin
        if (m_rec_first) begin
          if (record_words > 0) observed.push_back(record_open);
          record_open.kind = OUT_RECORD;
          record_open.ch = m_rec_data[27:24];
          record_open.value = '{default: 0};
          record_words = 0;
        end
        if (record_words >= 11) begin
          errors++;
          $display("ERROR: record longer than 11 words");
        end else begin
          record_open.value[record_words+1] = m_rec_data;
          record_words++;
          record_open.value[0] = record_words;
        end
      end
    end else begin
      record_words = 0;
      record_left  = 0;
    end
    pending_2 <= pending_1;
    pending_1 <= dump_pending;
  end

  function automatic string describe(record_t entry);
    string text;
    text = $sformatf("kind %0d ch %0d:", entry.kind, entry.ch);
    for (int i = 0; i < 12; i++) text = {text, $sformatf(" %0h", entry.value[i])};
    return text;
  endfunction

  task automatic compare_all();
    record_t want_list[$];
    record_t got_list [$];
    if (record_words > 0) observed.push_back(record_open);
    for (int kind = 0; kind <= OUT_RECORD; kind++) begin
      for (int c = 0; c < NCH; c++) begin
        want_list = expected.find(x) with (x.kind == kind && x.ch == c);
        got_list  = observed.find(x) with (x.kind == kind && x.ch == c);
        if (want_list.size() != got_list.size()) begin
          errors++;
          $display("ERROR: kind %0d ch %0d: %0d records, expected %0d", kind, c, got_list.size(),
                   want_list.size());
        end
        for (int i = 0; i < want_list.size() && i < got_list.size(); i++) begin
          checks++;
          if (want_list[i].value != got_list[i].value) begin
            errors++;
            if (errors < 40) begin
              $display("ERROR: kind %0d ch %0d item %0d", kind, c, i);
              $display("  expected %s", describe(want_list[i]));
              $display("  observed %s", describe(got_list[i]));
            end
          end
        end
      end
    end
  endtask

  initial begin
    load_files();
    wait (stimulus_done);
    compare_all();
    checks++;
    if (worst_service > 400) begin
      errors++;
      $display("ERROR: %0d clocks from a capture to its last output, above 400", worst_service);
    end
    checks += zero_checks + schedule_checks;
    $display("%0d checks, %0d errors, %0d overruns in stimulus", checks, errors, overruns);
    if (checks == 0) $fatal(1, "no check made");
    if (errors != 0) $fatal(1, "%0d mismatches", errors);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    wait (end_cycle > 0);
    while (cycle < end_cycle + 1000) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", end_cycle + 1000);
  end

endmodule
