`include "mw_defs.vh"

module tb_track;

  localparam MAX_SAMPLES = 1 << 18;
  localparam MAX_EVENTS = 1 << 14;
  localparam NCH = `MW_NCH;

  localparam EV_START = 1;
  localparam EV_HO = 2;
  localparam EV_TXC = 3;
  localparam EV_AID = 4;
  localparam EV_ENABLE = 5;
  localparam EV_EPOCH = 6;
  localparam EV_CODE_WR = 7;
  localparam EV_CODE_RD = 8;
  localparam EV_UPD = 9;
  localparam EV_RESET = 10;
  localparam EV_HOLD = 11;
  localparam EV_ACQ_RD = 12;
  localparam EV_TICK_STEP = 13;
  localparam EV_EXTRA = 14;
  localparam EV_FORCE_ACK = 15;
  localparam EV_SKIP = 16;

  localparam OUT_DUMP = 0;
  localparam OUT_START_ERR = 1;
  localparam OUT_DEADLINE = 2;
  localparam OUT_OVERRUN = 3;
  localparam OUT_HO_DROP = 4;
  localparam OUT_LATCH = 5;
  localparam OUT_GEN = 6;
  localparam OUT_RUNNING = 7;
  localparam OUT_TXC_REFUSE = 8;
  localparam OUT_LAGGED = 9;

  logic clk = 0;
  always #5 clk = ~clk;

  // channel-and-signal model in C
  import "DPI-C" function void mw_bank_reset();
  import "DPI-C" function void mw_bank_code_write(
    input int address,
    input int data
  );
  import "DPI-C" function int mw_bank_code_word(input int address);
  import "DPI-C" function void mw_bank_enable(input int mask);
  import "DPI-C" function void mw_bank_step(input int ticks);
  import "DPI-C" function void mw_bank_update(
    input int ch,
    input int gen,
    input int carr,
    input int code
  );
  import "DPI-C" function void mw_bank_txc(
    input int ch,
    input int gen,
    input int ticks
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
  import "DPI-C" function void mw_bank_aid(
    input int carr,
    input int code,
    input int rem
  );
  import "DPI-C" function void mw_bank_ack(input int ch);
  import "DPI-C" function int mw_bank_clock(
    input int valid,
    input int data,
    input longint tick,
    input int epoch
  );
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
  import "DPI-C" function longint mw_bank_event_value(
    input int index,
    input int slot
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
  import "DPI-C" function void mw_sig_noise(
    input longint seed,
    input real sigma,
    input real threshold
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
  import "DPI-C" function int mw_sig_sample(input longint n);

  // +cmodel: expected values from the C model in lockstep; +csignal: samples from its synthesizer
  bit use_c = 0;
  bit use_c_signal = 0;
  bit epoch_now;
  bit c_pending[12];
  int c_rise_sample[12];
  int c_rise_offset[12];

  // stimulus
  string out_dir;
  logic [1:0] samples[MAX_SAMPLES];
  int sample_count;
  longint unsigned tick0;
  int event_count;
  int ev_sample[MAX_EVENTS];
  int ev_offset[MAX_EVENTS];
  int ev_kind[MAX_EVENTS];
  logic [63:0] ev_arg[MAX_EVENTS][7];

  // expected results
  typedef struct {
    int sample;
    int offset;
    int kind;
    int ch;
    logic [63:0] value[14];
  } record_t;
  record_t expected[$];
  record_t observed[$];

  int checks = 0;
  int errors = 0;
  logic [NCH-1:0] dump_hold = 0;

  // bank ports
  logic rst_n = 0;
  logic smp_valid = 0;
  logic [1:0] smp_data = 0;
  logic [`MW_TICK_W-1:0] tick = 0;
  logic epoch_stb = 0;
  logic tstep_stb = 0;
  logic [`MW_STEP_W-1:0] tstep_ticks = 0;
  logic [NCH-1:0] ch_enable = 0;
  logic s_start_valid = 0;
  logic [`MW_CH_W-1:0] s_start_ch = 0;
  logic [`MW_NCO_W-1:0] s_start_carr = 0;
  logic [`MW_NCO_W-1:0] s_start_code = 0;
  logic [`MW_CHIP_W-1:0] s_start_chip = 0;
  logic [`MW_NCO_W-1:0] s_start_frac = 0;
  logic [`MW_TICK_W-1:0] s_start_tx_tick = 0;
  logic [`MW_TICK_W-1:0] s_start_tick = 0;
  logic s_ho_valid = 0;
  logic [`MW_CH_W-1:0] s_ho_ch = 0;
  logic [`MW_NCO_W-1:0] s_ho_carr = 0;
  logic [`MW_NCO_W-1:0] s_ho_code = 0;
  logic [`MW_CHIP_W-1:0] s_ho_chip = 0;
  logic [`MW_NCO_W-1:0] s_ho_frac = 0;
  logic [`MW_TICK_W-1:0] s_ho_tx_tick = 0;
  logic [`MW_TICK_W-1:0] s_ho_tick = 0;
  wire [NCH-1:0] ho_drop_evt;
  wire [NCH-1:0] txc_refuse_evt;
  logic s_txc_valid = 0;
  logic [`MW_CH_W-1:0] s_txc_ch = 0;
  logic [`MW_GEN_W-1:0] s_txc_gen = 0;
  logic [`MW_STEP_W-1:0] s_txc_ticks = 0;
  logic aid_valid = 0;
  logic [`MW_NCO_W-1:0] carr_aid = 0;
  logic [`MW_NCO_W-1:0] code_aid = 0;
  logic [`MW_AID_REM_W-1:0] code_aid_rem = 0;
  logic s_code_wr = 0;
  logic s_code_rd = 0;
  logic [`MW_CODE_AW-1:0] s_code_addr = 0;
  logic [31:0] s_code_wdata = 0;
  wire s_code_rvalid;
  wire [31:0] s_code_rdata;
  logic s_acq_rd = 0;
  logic [`MW_CODE_AW-1:0] s_acq_addr = 0;
  wire s_acq_rvalid;
  wire [31:0] s_acq_rdata;
  wire [NCH-1:0] dump_pending;
  logic [`MW_CH_W-1:0] s_dump_sel = 0;
  logic s_dump_ack = 0;
  wire [`MW_ACC_W-1:0] s_dump_ie;
  wire [`MW_ACC_W-1:0] s_dump_qe;
  wire [`MW_ACC_W-1:0] s_dump_ip;
  wire [`MW_ACC_W-1:0] s_dump_qp;
  wire [`MW_ACC_W-1:0] s_dump_il;
  wire [`MW_ACC_W-1:0] s_dump_ql;
  wire [`MW_TICK_W-1:0] s_dump_tx_tick;
  wire [`MW_GEN_W-1:0] s_dump_gen;
  wire s_dump_first;
  wire [`MW_NCO_W-1:0] s_dump_init_carr;
  wire [`MW_NCO_W-1:0] s_dump_init_code;
  logic s_upd_valid = 0;
  logic [`MW_CH_W-1:0] s_upd_ch = 0;
  logic [`MW_GEN_W-1:0] s_upd_gen = 0;
  logic [`MW_NCO_W-1:0] s_upd_carr = 0;
  logic [`MW_NCO_W-1:0] s_upd_code = 0;
  wire latch_done;
  wire [`MW_TICK_W-1:0] meas_tick;
  logic [`MW_CH_W-1:0] s_meas_sel = 0;
  wire s_meas_valid;
  wire [`MW_GEN_W-1:0] s_meas_gen;
  wire [`MW_CHIP_W-1:0] s_meas_chip;
  wire [`MW_NCO_W-1:0] s_meas_frac;
  wire [`MW_TICK_W-1:0] s_meas_tx_tick;
  wire [`MW_CARR_CYC_W-1:0] s_meas_carr_cyc;
  wire [`MW_NCO_W-1:0] s_meas_carr_phase;
  wire s_meas_txc;
  wire [NCH-1:0] ch_running;
  wire [NCH-1:0] ch_lagged;
  wire [NCH*`MW_GEN_W-1:0] ch_gen;
  wire [NCH-1:0] start_err_evt;
  wire [NCH-1:0] deadline_evt;
  wire [NCH-1:0] overrun_evt;

  mw_track_bank u_bank (
      .clk              (clk),
      .rst_n            (rst_n),
      .smp_valid        (smp_valid),
      .smp_data         (smp_data),
      .tick             (tick),
      .epoch_stb        (epoch_stb),
      .tstep_stb        (tstep_stb),
      .tstep_ticks      (tstep_ticks),
      .ch_enable        (ch_enable),
      .s_start_valid    (s_start_valid),
      .s_start_ch       (s_start_ch),
      .s_start_carr     (s_start_carr),
      .s_start_code     (s_start_code),
      .s_start_chip     (s_start_chip),
      .s_start_frac     (s_start_frac),
      .s_start_tx_tick  (s_start_tx_tick),
      .s_start_tick     (s_start_tick),
      .s_ho_valid       (s_ho_valid),
      .s_ho_ch          (s_ho_ch),
      .s_ho_carr        (s_ho_carr),
      .s_ho_code        (s_ho_code),
      .s_ho_chip        (s_ho_chip),
      .s_ho_frac        (s_ho_frac),
      .s_ho_tx_tick     (s_ho_tx_tick),
      .s_ho_tick        (s_ho_tick),
      .ho_drop_evt      (ho_drop_evt),
      .s_txc_valid      (s_txc_valid),
      .s_txc_ch         (s_txc_ch),
      .s_txc_gen        (s_txc_gen),
      .s_txc_ticks      (s_txc_ticks),
      .txc_refuse_evt   (txc_refuse_evt),
      .aid_valid        (aid_valid),
      .carr_aid         (carr_aid),
      .code_aid         (code_aid),
      .code_aid_rem     (code_aid_rem),
      .s_code_wr        (s_code_wr),
      .s_code_rd        (s_code_rd),
      .s_code_addr      (s_code_addr),
      .s_code_wdata     (s_code_wdata),
      .s_code_rvalid    (s_code_rvalid),
      .s_code_rdata     (s_code_rdata),
      .s_acq_rd         (s_acq_rd),
      .s_acq_addr       (s_acq_addr),
      .s_acq_rvalid     (s_acq_rvalid),
      .s_acq_rdata      (s_acq_rdata),
      .dump_pending     (dump_pending),
      .s_dump_sel       (s_dump_sel),
      .s_dump_ack       (s_dump_ack),
      .s_dump_ie        (s_dump_ie),
      .s_dump_qe        (s_dump_qe),
      .s_dump_ip        (s_dump_ip),
      .s_dump_qp        (s_dump_qp),
      .s_dump_il        (s_dump_il),
      .s_dump_ql        (s_dump_ql),
      .s_dump_tx_tick   (s_dump_tx_tick),
      .s_dump_gen       (s_dump_gen),
      .s_dump_first     (s_dump_first),
      .s_dump_init_carr (s_dump_init_carr),
      .s_dump_init_code (s_dump_init_code),
      .s_upd_valid      (s_upd_valid),
      .s_upd_ch         (s_upd_ch),
      .s_upd_gen        (s_upd_gen),
      .s_upd_carr       (s_upd_carr),
      .s_upd_code       (s_upd_code),
      .latch_done       (latch_done),
      .meas_tick        (meas_tick),
      .s_meas_sel       (s_meas_sel),
      .s_meas_valid     (s_meas_valid),
      .s_meas_gen       (s_meas_gen),
      .s_meas_chip      (s_meas_chip),
      .s_meas_frac      (s_meas_frac),
      .s_meas_tx_tick   (s_meas_tx_tick),
      .s_meas_carr_cyc  (s_meas_carr_cyc),
      .s_meas_carr_phase(s_meas_carr_phase),
      .s_meas_txc       (s_meas_txc),
      .ch_running       (ch_running),
      .ch_lagged        (ch_lagged),
      .ch_gen           (ch_gen),
      .start_err_evt    (start_err_evt),
      .deadline_evt     (deadline_evt),
      .overrun_evt      (overrun_evt)
  );

  task automatic load_signal();
    int fd;
    int code;
    int index;
    int prn;
    longint seed;
    real sigma;
    real threshold;
    real values[7];
    fd = $fopen({out_dir, "/signal.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/signal.txt", out_dir);
    code = $fscanf(fd, "%d %f %f\n", seed, sigma, threshold);
    if (code != 3) $fatal(1, "signal.txt: bad noise line");
    mw_sig_noise(seed, sigma, threshold);
    while (!$feof(
        fd
    )) begin
      code = $fscanf(
          fd,
          "%d %d %f %f %f %f %f %f %f\n",
          index,
          prn,
          values[0],
          values[1],
          values[2],
          values[3],
          values[4],
          values[5],
          values[6]
      );
      if (code <= 0) break;
      if (code != 9) $fatal(1, "signal.txt: unparsed line");
      mw_sig_config(index, prn, values[0], values[1], values[2], values[3], values[4], values[5],
                    values[6]);
    end
    $fclose(fd);
  endtask

  // stimulus and expected files
  task automatic load_files();
    int fd;
    int code;
    int kind;
    record_t entry;
    if (!$value$plusargs("out=%s", out_dir)) $fatal(1, "no +out=DIR");

    fd = $fopen({out_dir, "/samples.hex"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/samples.hex", out_dir);
    code = $fscanf(fd, "%d %h\n", sample_count, tick0);
    if (code != 2 || sample_count > MAX_SAMPLES) $fatal(1, "bad samples.hex header");
    for (int n = 0; n < sample_count; n++) begin
      code = $fscanf(fd, "%h\n", samples[n]);
      if (code != 1) $fatal(1, "samples.hex: short at %0d", n);
    end
    $fclose(fd);

    fd = $fopen({out_dir, "/events.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/events.txt", out_dir);
    event_count = 0;
    while (!$feof(
        fd
    )) begin
      code = $fscanf(
          fd,
          "%d %d %d %h %h %h %h %h %h %h\n",
          ev_sample[event_count],
          ev_offset[event_count],
          ev_kind[event_count],
          ev_arg[event_count][0],
          ev_arg[event_count][1],
          ev_arg[event_count][2],
          ev_arg[event_count][3],
          ev_arg[event_count][4],
          ev_arg[event_count][5],
          ev_arg[event_count][6]
      );
      if (code == 10) event_count++;
      else if (code > 0) $fatal(1, "events.txt: unparsed line after event %0d", event_count);
      else break;
      if (event_count >= MAX_EVENTS) $fatal(1, "too many events");
    end
    $fclose(fd);

    use_c = $test$plusargs("cmodel");
    use_c_signal = $test$plusargs("csignal");
    if (use_c_signal && !use_c) $fatal(1, "+csignal needs +cmodel");
    if (use_c) begin
      mw_bank_reset();
      for (int c = 0; c < NCH; c++) c_pending[c] = 0;
    end
    if (use_c_signal) load_signal();
    if (use_c) return;

    fd = $fopen({out_dir, "/expected.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/expected.txt", out_dir);
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%d %d %d %d", entry.sample, entry.offset, entry.kind, entry.ch);
      if (code <= 0) break;
      if (code != 4) $fatal(1, "expected.txt: unparsed line");
      for (int i = 0; i < 14; i++) begin
        code = $fscanf(fd, " %h", entry.value[i]);
        if (code != 1) $fatal(1, "expected.txt: short line");
      end
      expected.push_back(entry);
    end
    $fclose(fd);
  endtask

  // sample frame, tick and events
  int cycle = 0;
  int frame_base = 8;
  int sample_index;
  int frame_phase;
  int next_event = 0;
  int reset_left = 0;
  bit stimulus_done = 0;
  bit in_reset;
  longint unsigned tick_offset = 0;
  bit extra_now;
  bit skip_now;
  bit code_rd_hold = 0;
  logic [1:0] extra_data;

  function automatic void clear_strobes();
    s_start_valid <= 0;
    s_ho_valid <= 0;
    s_txc_valid <= 0;
    aid_valid <= 0;
    s_code_wr <= 0;
    s_code_rd <= 0;
    s_acq_rd <= 0;
    s_upd_valid <= 0;
    epoch_stb <= 0;
    tstep_stb <= 0;
  endfunction

  // code read checks
  logic [31:0] code_read_expect[$];
  logic [`MW_CODE_AW-1:0] code_read_addr[$];
  int code_read_clock[$];
  logic [31:0] acq_read_expect[$];
  int acq_read_clock[$];

  task automatic apply_event(int index);
    logic [63:0] a[7];
    a = ev_arg[index];
    case (ev_kind[index])
      EV_START: begin
        if (use_c) mw_bank_start(a[0], a[1], a[2], a[3], a[4], a[5], a[6], 0);
        s_start_valid <= 1;
        s_start_ch <= a[0];
        s_start_carr <= a[1];
        s_start_code <= a[2];
        s_start_chip <= a[3];
        s_start_frac <= a[4];
        s_start_tx_tick <= a[5];
        s_start_tick <= a[6];
      end
      EV_HO: begin
        if (use_c) mw_bank_start(a[0], a[1], a[2], a[3], a[4], a[5], a[6], 1);
        s_ho_valid <= 1;
        s_ho_ch <= a[0];
        s_ho_carr <= a[1];
        s_ho_code <= a[2];
        s_ho_chip <= a[3];
        s_ho_frac <= a[4];
        s_ho_tx_tick <= a[5];
        s_ho_tick <= a[6];
      end
      EV_TXC: begin
        if (use_c) mw_bank_txc(a[0], a[1], a[2]);
        s_txc_valid <= 1;
        s_txc_ch <= a[0];
        s_txc_gen <= a[1];
        s_txc_ticks <= a[2];
      end
      EV_AID: begin
        if (use_c) mw_bank_aid(a[0], a[1], a[2]);
        aid_valid <= 1;
        carr_aid <= a[0];
        code_aid <= a[1];
        code_aid_rem <= a[2];
      end
      EV_ENABLE: begin
        if (use_c) mw_bank_enable(a[0]);
        ch_enable <= a[0];
      end
      EV_EPOCH: begin
        epoch_stb <= 1;
        epoch_now = 1;
      end
      EV_CODE_WR: begin
        if (use_c) mw_bank_code_write(a[0], a[1]);
        s_code_wr <= 1;
        s_code_addr <= a[0];
        s_code_wdata <= a[1];
      end
      EV_CODE_RD: begin
        s_code_rd   <= 1;
        s_code_addr <= a[0];
        code_rd_hold = a[2][0];
        code_read_addr.push_back(a[0]);
        if (use_c) a[1] = mw_bank_code_word(a[0]);
        code_read_clock.push_back(cycle + 1);
        code_read_expect.push_back(a[1]);
      end
      EV_UPD: begin
        if (use_c) mw_bank_update(a[0], a[1], a[2], a[3]);
        s_upd_valid <= 1;
        s_upd_ch <= a[0];
        s_upd_gen <= a[1];
        s_upd_carr <= a[2];
        s_upd_code <= a[3];
      end
      EV_HOLD: dump_hold <= a[0];
      EV_TICK_STEP: tick_offset += a[0];
      EV_FORCE_ACK: ;
      EV_EXTRA: begin
        extra_now  = 1;
        extra_data = a[0];
      end
      EV_SKIP: skip_now = 1;
      EV_ACQ_RD: begin
        s_acq_rd   <= 1;
        s_acq_addr <= a[0];
        if (use_c) a[1] = mw_bank_code_word(a[0]);
        acq_read_expect.push_back(a[1]);
        acq_read_clock.push_back(cycle + 1);
      end
      EV_RESET: begin
        if (use_c) begin
          mw_bank_reset();
          for (int c = 0; c < NCH; c++) c_pending[c] = 0;
        end
        reset_left = a[0];
        ch_enable <= 0;
      end
      default: $fatal(1, "unknown event kind %0d", ev_kind[index]);
    endcase
  endtask

  // one clock of the C model; its events become expected records
  task automatic c_step(bit valid, logic [1:0] data, longint unsigned tick_now, bit epoch,
                        int clock);
    int count;
    int kind;
    int ch;
    longint v[8];
    record_t entry;
    int offset;
    count = mw_bank_clock(valid, data, tick_now, epoch);
    for (int i = 0; i < count; i++) begin
      mw_bank_event(i, kind, ch, v[0], v[1], v[2], v[3], v[4], v[5], v[6], v[7]);
      entry.kind = kind;
      entry.ch = ch;
      entry.value = '{default: 0};
      for (int k = 0; k < 8; k++) entry.value[k] = v[k];
      if (kind == OUT_LATCH) begin
        entry.value[8] = mw_bank_event_value(i, 8);
        entry.sample   = position(clock, offset);
        entry.offset   = offset;
        expected.push_back(entry);
      end else if (kind == OUT_DUMP) begin
        if (!c_pending[ch]) begin
          c_rise_sample[ch] = position(clock + 2, offset);
          c_rise_offset[ch] = offset;
        end
        c_pending[ch] = 1;
      end else begin
        // a sample's dump events show two clocks after it, the others in the next clock
        entry.sample =
            position(clock + ((kind == OUT_DEADLINE || kind == OUT_OVERRUN) ? 2 : 1), offset);
        entry.offset = offset;
        expected.push_back(entry);
      end
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    sample_index = (cycle + 1 - frame_base) / 5;
    frame_phase  = (cycle + 1 - frame_base) % 5;
    tick <= tick0 + cycle + 1;
    clear_strobes();
    epoch_now = 0;
    extra_now = 0;
    skip_now = 0;

    // a host read held high as an APB access would, up to its data clock
    if (code_rd_hold) begin
      if (s_code_rvalid) code_rd_hold = 0;
      else s_code_rd <= 1;
    end
    if (cycle + 1 >= frame_base && !stimulus_done) begin
      while (next_event < event_count && ev_sample[next_event] == sample_index &&
             ev_offset[next_event] == frame_phase) begin
        apply_event(next_event);
        next_event++;
      end
      if (next_event < event_count && (ev_sample[next_event] < sample_index ||
          (ev_sample[next_event] == sample_index && ev_offset[next_event] < frame_phase)))
        $fatal(1, "events.txt out of order at event %0d", next_event);

      // the step strobe comes in the clock before the tick moves
      for (
          int i = next_event;
          i < event_count && ev_sample[i] * 5 + ev_offset[i] == sample_index * 5 + frame_phase + 1;
          i++
      ) begin
        if (ev_kind[i] == EV_TICK_STEP) begin
          tstep_stb   <= 1;
          tstep_ticks <= ev_arg[i][0][`MW_STEP_W-1:0];
          if (use_c) mw_bank_step(ev_arg[i][0][`MW_STEP_W-1:0]);
        end
      end
      tick <= tick0 + cycle + 1 + tick_offset;
      in_reset = reset_left > 0;
      if (in_reset) begin
        rst_n <= 0;
        reset_left--;
      end else rst_n <= 1;
      if (frame_phase == 0 && sample_index < sample_count && !skip_now) begin
        if (use_c_signal) samples[sample_index] = mw_sig_sample(sample_index);
        smp_valid <= !in_reset;
        smp_data  <= samples[sample_index];
      end else if (extra_now) begin
        // an extra sample off the five-clock cadence
        smp_valid <= !in_reset;
        smp_data  <= extra_data;
      end else smp_valid <= 0;
      if (use_c && !in_reset) begin
        if (frame_phase != 0 && extra_now)
          c_step(1, extra_data, tick0 + cycle + 1 + tick_offset, epoch_now, cycle + 1);
        else
          c_step(frame_phase == 0 && sample_index < sample_count && !skip_now,
                 samples[sample_index], tick0 + cycle + 1 + tick_offset, epoch_now, cycle + 1);
      end
      if (sample_index >= sample_count) stimulus_done = 1;
    end else smp_valid <= 0;
  end

  // loop engine stand-in: round robin over pending dumps
  int dump_state = 0;
  int dump_ch = 0;
  int dump_wait = 0;
  int pend_sample[NCH];
  int pend_offset[NCH];
  logic [NCH-1:0] pending_seen = 0;

  function automatic int position(int at_cycle, output int offset);
    offset = (at_cycle - frame_base) % 5;
    return (at_cycle - frame_base) / 5;
  endfunction

  // acknowledges forced at given clocks, for a held channel, outside the stand-in's own services
  int force_clock[$];
  int force_ch[$];

  initial begin
    wait (event_count > 0);
    for (int i = 0; i < event_count; i++) begin
      if (ev_kind[i] == EV_FORCE_ACK) begin
        force_clock.push_back(frame_base + 5 * ev_sample[i] + ev_offset[i]);
        force_ch.push_back(ev_arg[i][0]);
      end
    end
  end

  always @(posedge clk) begin
    s_dump_ack <= 0;
    if (force_clock.size() > 0 && force_clock[0] == cycle + 1) begin
      if (dump_state != 0) $fatal(1, "forced acknowledge during a service");
      s_dump_sel <= force_ch[0];
      s_dump_ack <= 1;
      void'(force_clock.pop_front());
      void'(force_ch.pop_front());
    end else if (!rst_n) begin
      dump_state <= 0;
      pending_seen = 0;
    end else begin
      for (int c = 0; c < NCH; c++) begin
        if (dump_pending[c] && !pending_seen[c]) begin
          int offset;
          pend_sample[c] = position(cycle, offset);
          pend_offset[c] = offset;
        end
      end
      pending_seen = dump_pending;
      case (dump_state)
        0:
        if ((dump_pending & ~dump_hold) != 0) begin
          for (int k = 1; k <= NCH; k++) begin
            if (dump_pending[(dump_ch+k)%NCH] && !dump_hold[(dump_ch+k)%NCH]) begin
              dump_ch <= (dump_ch + k) % NCH;
              s_dump_sel <= (dump_ch + k) % NCH;
              break;
            end
          end
          dump_wait  <= $urandom_range(3, 0);
          dump_state <= 1;
        end
        1:
        if (dump_wait == 0) dump_state <= 2;
        else dump_wait <= dump_wait - 1;
        2: begin
          record_t entry;
          entry.sample = pend_sample[dump_ch];
          entry.offset = pend_offset[dump_ch];
          entry.kind = OUT_DUMP;
          entry.ch = dump_ch;
          entry.value = '{default: 0};
          entry.value[0] = s_dump_gen;
          entry.value[1] = s_dump_first;
          entry.value[2] = s_dump_ie;
          entry.value[3] = s_dump_qe;
          entry.value[4] = s_dump_ip;
          entry.value[5] = s_dump_qp;
          entry.value[6] = s_dump_il;
          entry.value[7] = s_dump_ql;
          entry.value[8] = s_dump_tx_tick;
          entry.value[9] = s_dump_init_carr;
          entry.value[10] = s_dump_init_code;
          observed.push_back(entry);
          if (use_c) begin
            longint d[11];
            if (!c_pending[dump_ch]) begin
              errors++;
              $display("ERROR: channel %0d dump captured while the model holds none", dump_ch);
            end
            mw_bank_dump(dump_ch, d[0], d[1], d[2], d[3], d[4], d[5], d[6], d[7], d[8], d[9],
                         d[10]);
            entry.sample = c_rise_sample[dump_ch];
            entry.offset = c_rise_offset[dump_ch];
            for (int k = 0; k < 11; k++) entry.value[k] = d[k];
            expected.push_back(entry);
            c_pending[dump_ch] = 0;
            mw_bank_ack(dump_ch);
          end
          s_dump_ack <= 1;
          dump_state <= 3;
        end
        default: dump_state <= 0;
      endcase
    end
  end

  // error events
  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < NCH; c++) begin
        record_t entry;
        int offset;
        entry.value = '{default: 0};
        entry.ch = c;
        entry.sample = position(cycle, offset);
        entry.offset = offset;
        if (start_err_evt[c]) begin
          entry.kind = OUT_START_ERR;
          observed.push_back(entry);
        end
        if (deadline_evt[c]) begin
          entry.kind = OUT_DEADLINE;
          observed.push_back(entry);
        end
        if (overrun_evt[c]) begin
          entry.kind = OUT_OVERRUN;
          observed.push_back(entry);
        end
        if (ho_drop_evt[c]) begin
          entry.kind = OUT_HO_DROP;
          observed.push_back(entry);
        end
        if (txc_refuse_evt[c]) begin
          entry.kind = OUT_TXC_REFUSE;
          observed.push_back(entry);
        end
      end
    end
  end

  // generation, running and lagged changes, outside reset and its first clock
  logic [NCH*`MW_GEN_W-1:0] gen_seen = 0;
  logic [NCH-1:0] running_seen = 0;
  logic [NCH-1:0] lagged_seen = 0;
  logic rst_seen = 0;

  always @(posedge clk) begin
    if (rst_n && rst_seen) begin
      for (int c = 0; c < NCH; c++) begin
        record_t entry;
        int offset;
        entry.value = '{default: 0};
        entry.ch = c;
        entry.sample = position(cycle, offset);
        entry.offset = offset;
        if (ch_gen[c*`MW_GEN_W+:`MW_GEN_W] !== gen_seen[c*`MW_GEN_W+:`MW_GEN_W]) begin
          entry.kind = OUT_GEN;
          entry.value[0] = ch_gen[c*`MW_GEN_W+:`MW_GEN_W];
          observed.push_back(entry);
        end
        if (ch_running[c] !== running_seen[c]) begin
          entry.kind = OUT_RUNNING;
          entry.value[0] = ch_running[c];
          observed.push_back(entry);
        end
        if (ch_lagged[c] !== lagged_seen[c]) begin
          entry.kind = OUT_LAGGED;
          entry.value[0] = ch_lagged[c];
          observed.push_back(entry);
        end
      end
    end
    gen_seen <= ch_gen;
    running_seen <= ch_running;
    lagged_seen <= ch_lagged;
    rst_seen <= rst_n;
  end

  // epoch latch readout through the measurement mux
  int latch_state = 0;
  int latch_ch = 0;
  int latch_epoch_sample = 0;
  int latch_epoch_offset = 0;
  logic [`MW_TICK_W-1:0] latch_tick;

  always @(posedge clk) begin
    if (epoch_stb && smp_valid) latch_epoch_sample = position(cycle, latch_epoch_offset);
    if (!rst_n) latch_state <= 0;
    else begin
      case (latch_state)
        0:
        if (latch_done) begin
          latch_tick <= meas_tick;
          s_meas_sel <= 0;
          latch_ch <= 0;
          latch_state <= 1;
        end
        1: begin
          s_meas_sel <= 1;
          latch_ch <= 0;
          latch_state <= 2;
        end
        default: begin
          record_t entry;
          entry.sample = latch_epoch_sample;
          entry.offset = latch_epoch_offset;
          entry.kind = OUT_LATCH;
          entry.ch = latch_ch;
          entry.value = '{default: 0};
          entry.value[0] = s_meas_valid;
          if (s_meas_valid) begin
            entry.value[1] = s_meas_gen;
            entry.value[2] = s_meas_chip;
            entry.value[3] = s_meas_frac;
            entry.value[4] = s_meas_tx_tick;
            entry.value[5] = s_meas_carr_cyc;
            entry.value[6] = s_meas_carr_phase;
            entry.value[8] = s_meas_txc;
          end
          entry.value[7] = latch_tick;
          observed.push_back(entry);
          if (latch_ch == NCH - 1) latch_state <= 0;
          else begin
            s_meas_sel <= latch_ch + 2;
            latch_ch   <= latch_ch + 1;
          end
        end
      endcase
    end
  end

  // latch_done in the clock after each epoch strobe
  logic epoch_1 = 0;
  logic rst_1 = 0;
  always @(posedge clk) begin
    if (rst_n && rst_1) begin
      checks++;
      if (latch_done !== epoch_1) begin
        errors++;
        $display("ERROR: cycle %0d latch_done %b, epoch strobe in the clock before %b", cycle,
                 latch_done, epoch_1);
      end
    end
    epoch_1 <= epoch_stb && rst_n;
    rst_1   <= rst_n;
  end

  // code RAM reads of the acquisition port
  always @(posedge clk) begin
    if (rst_n && s_acq_rvalid) begin
      checks++;
      if (acq_read_expect.size() == 0) begin
        errors++;
        $display("ERROR: acquisition read data without a read");
      end else begin
        logic [31:0] want;
        want = acq_read_expect.pop_front();
        if (cycle - acq_read_clock.pop_front() > 15) begin
          errors++;
          $display("ERROR: acquisition read answered later than 15 clocks");
        end
        if (s_acq_rdata !== want) begin
          errors++;
          $display("ERROR: acquisition read got %h, expected %h", s_acq_rdata, want);
        end
      end
    end
  end

  // code RAM host reads
  always @(posedge clk) begin
    if (rst_n && s_code_rvalid) begin
      checks++;
      if (code_read_expect.size() == 0) begin
        errors++;
        $display("ERROR: code read data without a read");
      end else begin
        logic [31:0] want;
        want = code_read_expect.pop_front();
        void'(code_read_addr.pop_front());
        if (cycle - code_read_clock.pop_front() > 15) begin
          errors++;
          $display("ERROR: code read answered later than 15 clocks");
        end
        if (s_code_rdata !== want) begin
          errors++;
          $display("ERROR: code read got %h, expected %h", s_code_rdata, want);
        end
      end
    end
  end

  // comparison, one queue per kind and channel in order
  function automatic string describe(record_t entry);
    string text;
    text = $sformatf("kind %0d ch %0d sample %0d.%0d:", entry.kind, entry.ch, entry.sample,
                     entry.offset);
    for (int i = 0; i < 11; i++) text = {text, $sformatf(" %0h", entry.value[i])};
    return text;
  endfunction

  task automatic compare_all();
    record_t want_list[$];
    record_t got_list [$];
    for (int kind = 0; kind <= OUT_LAGGED; kind++) begin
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
          if (want_list[i].sample != got_list[i].sample ||
              want_list[i].offset != got_list[i].offset ||
              want_list[i].value != got_list[i].value) begin
            errors++;
            if (errors < 40) begin
              $display("ERROR: mismatch, record %0d", i);
              $display("  expected %s", describe(want_list[i]));
              $display("  observed %s", describe(got_list[i]));
            end
          end
        end
      end
    end
  endtask

  // end of test and cycle watchdog
  initial begin
    load_files();
    wait (stimulus_done);
    repeat (200) @(posedge clk);
    compare_all();
    if (acq_read_expect.size() != 0) begin
      errors++;
      $display("ERROR: %0d acquisition reads never answered", acq_read_expect.size());
    end
    if (code_read_expect.size() != 0) begin
      errors++;
      $display("ERROR: %0d code reads never answered", code_read_expect.size());
    end
    $display("%0d checks, %0d errors", checks, errors);
    if (checks == 0) $fatal(1, "no check made");
    if (errors != 0) $fatal(1, "%0d mismatches", errors);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    int limit;
    wait (sample_count > 0);
    limit = frame_base + 5 * sample_count + 1000;
    while (cycle < limit) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", limit);
  end

endmodule
