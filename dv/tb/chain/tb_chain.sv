module tb_chain;

  import "DPI-C" function int chain_load(input string path);
  import "DPI-C" function longint chain_param(input string key);
  import "DPI-C" function real chain_real(input string key);
  import "DPI-C" function int chain_sample(input longint tick);
  import "DPI-C" function void chain_dac(input longint tick, input int word);
  import "DPI-C" function real chain_bias(input longint tick);
  import "DPI-C" function real chain_freq_max();
  import "DPI-C" function real chain_delay(input longint tick);
  import "DPI-C" function void chain_init(
    input longint tick, output int chip, output int fraction, output longint transmit_epoch,
    output int carrier_word, output int code_word);
  import "DPI-C" function void chain_prediction(
    input longint t_ref, output longint c0, output int c1, output int c2);
  import "DPI-C" function real chain_true_residual(
    input longint c0, input int c1, input int c2, input longint t_ref, input longint ts,
    input longint tp);

`include "mw_defs.vh"
`include "chain_harness.svh"

  // dump FIFO and raw records
  localparam int FIFO_WORDS = 256;
  localparam int RAW_WORDS = 8;
  localparam int NAV_WORDS = 4;
  localparam int TYPE_NAV = 1;
  localparam int TYPE_RAW = 2;

  // scenario
  int channel;
  int prn;
  int fifo_fill_ms;
  real bias_tol_ns;
  real pulse_tol_ns;
  longint period_ticks;

  // results
  longint start_tick;
  longint t_ref;
  longint pred_c0;
  int pred_c1;
  int pred_c2;
  bit pred_committed = 0;
  int first_valid_epoch = -1;
  bit epoch_valid[int];
  int epochs_checked = 0;
  real bias_err_max = 0.0;
  real bias_err_sum2 = 0.0;
  real lock_ms = 0.0;
  longint start_cycle;
  real bias_err_sum = 0.0;
  longint kept_raw_bias = 0;
  real epoch_truth[int];
  longint pred_offset = 0;

  // period cut: the period written after epoch 0 and the last boundary of the old period
  int cut_period_ms = 0;
  longint cut_period_ticks = 0;
  localparam int CUT_EDGE = 1;
  bit period_cut_run = 0;

  // time step armed with the shorter period
  bit cut_step_armed = 0;
  int cut_step_ticks = 0;

  // cold start
  bit cold = 0;
  int first_valid_k = 1;
  int last_epoch_k = 0;
  int commit_k = 1;
  bit acq_recording = 0;
  longint acq_first_tick;
  byte acq_samples[$];
  int acq_searches = 0;
  longint acq_start_offset = -1;
  longint acq_span = -1;
  real handover_error_ns = 0.0;
  longint handover_tick = 0;

  function automatic longint boundary(input int k);
    if (cut_period_ticks == 0 || k <= CUT_EDGE)
      return (start_tick + longint'(k) * period_ticks) & MASK48;
    return (start_tick + longint'(CUT_EDGE) * period_ticks +
            longint'(k - CUT_EDGE) * cut_period_ticks) & MASK48;
  endfunction

  // settling threshold THR of a period (Time base and PPS, section Boundaries and epochs)
  function automatic longint thr_ticks(input int period);
    return 64'd20460 * longint'(period) + 64'd82096;
  endfunction

  // period of pulse k's target: the one copied at edge k-1
  function automatic int pulse_period(input int k);
    return cut_period_ticks == 0 || k <= CUT_EDGE ? period_ms : cut_period_ms;
  endfunction

  // samples from the signal and oscillator model, five clocks apart on multiples of five
  // unless a scenario sets another spacing after the sample of a given tick
  longint sample_tick = -1;
  int sample_spacing[longint];

  always @(negedge clk) begin
    longint next_tick;
    if (ticking) begin
      next_tick = cycle + 1 + tick_offset;
      if (sample_tick < 0)
        sample_tick = ((next_tick + CLOCKS_PER_SAMPLE - 1) / CLOCKS_PER_SAMPLE) * CLOCKS_PER_SAMPLE;
      if (next_tick == sample_tick) begin
        sample_valid = 1;
        sample_data = chain_sample(next_tick)[1:0];
        if (acq_recording) begin
          if (acq_samples.size() == 0) acq_first_tick = next_tick;
          acq_samples.push_back(byte'(sample_data));
        end
        sample_tick += sample_spacing.exists(next_tick) ? sample_spacing[next_tick] : CLOCKS_PER_SAMPLE;
      end else begin
        sample_valid = 0;
      end
    end
  end

  // first sample tick at or after a tick, on the slots of the next sample
  function automatic longint sample_at_or_after(input longint tick);
    longint phase;
    phase = sample_tick % CLOCKS_PER_SAMPLE;
    return ((tick - phase + CLOCKS_PER_SAMPLE - 1) / CLOCKS_PER_SAMPLE) * CLOCKS_PER_SAMPLE + phase;
  endfunction

  function automatic longint scenario_param(input string key);
    return chain_param(key);
  endfunction

  task automatic oscillator_dac(input longint tick, input int word);
    chain_dac(tick, word);
  endtask

  task automatic pulse_rise(input int k, input longint at);
  endtask

  task automatic posting_target(input int k, output longint target_boundary,
                                output int target_period, output int target_cable,
                                output int target_user);
    target_boundary = boundary(k);
    target_period = pulse_period(k);
    target_cable = cable_ps;
    target_user = user_ps;
  endtask

  task automatic expected_faults(input logic [31:0] irq_status, output logic [31:0] allowed);
    allowed = clamp_allowed ? 32'd1 << `MW_IRQ_PPS_CLAMP : 0;
  endtask

  // pulse time against the true boundary with the user offset; the cable delay is in the bias
  task automatic check_pulse_truth(input int k);
    real true_time;
    real error_ns;
    if (!epoch_valid.exists(k - 1) || !epoch_valid[k-1]) return;
    if (cut_period_ticks != 0) begin
      check_pulse_offset(k);
      return;
    end

    // the bias tolerance, plus the bias rate over a period taken as wrong by up to twice the
    // largest true rate, plus 1 ns for the noise of the filtered rate
    pulse_tol_ns = epoch_tolerance(posted_edge[k]) + 1.0 +
        2.0 * chain_freq_max() * real'(period_ticks) * TICK_NS;
    true_time = real'(posted_edge[k]) + real'(posted_corr_ps[k]) / TICK_PS -
        chain_bias(posted_edge[k]);
    error_ns = (true_time - real'(boundary(k)) - real'(user_ps) / TICK_PS) * TICK_NS;
    pulses_truth++;
    if ((error_ns < 0 ? -error_ns : error_ns) > pulse_err_max)
      pulse_err_max = error_ns < 0 ? -error_ns : error_ns;
    $display("pulse %0d: edge %0d corr %0d ps, error against truth %.3f ns", k, posted_edge[k],
             posted_corr_ps[k], error_ns);
    checks++;
    if ((error_ns < 0 ? -error_ns : error_ns) > pulse_tol_ns)
      fail($sformatf("pulse %0d off truth by %.3f ns, tolerance %.3f ns", k, error_ns,
                     pulse_tol_ns));
  endtask

  // pulse time on the receiver's ticks against its boundary plus the true residual of the
  // epoch before, with the settings and the clamp of its own period
  task automatic check_pulse_offset(input int k);
    real quarter;
    real offset;
    real placed;
    real error_ns;
    bit clamped;
    if (!epoch_truth.exists(k - 1)) return;
    pulse_tol_ns = epoch_tolerance(posted_edge[k]) + 1.0 +
        2.0 * chain_freq_max() * real'(pulse_period(k)) * TICKS_PER_MS * TICK_NS;
    quarter = 20460.0 * real'(pulse_period(k));
    offset = epoch_truth[k-1] + real'(user_ps - cable_ps) / TICK_PS;
    clamped = offset > quarter || offset < -quarter;
    if (offset > quarter) offset = quarter;
    if (offset < -quarter) offset = -quarter;
    placed = real'(posted_edge[k] - boundary(k)) + real'(posted_corr_ps[k]) / TICK_PS;
    error_ns = (placed - offset) * TICK_NS;
    pulses_truth++;
    if (abs_real(error_ns) > pulse_err_max) pulse_err_max = abs_real(error_ns);
    $display("pulse %0d: edge %0d corr %0d ps, %.4f ms from boundary %0d, expected %.4f ms%s, error %.3f ns",
             k, posted_edge[k], posted_corr_ps[k], placed / TICKS_PER_MS, boundary(k),
             offset / TICKS_PER_MS, clamped ? " (clamped)" : "", error_ns);
    checks++;
    if (abs_real(error_ns) > pulse_tol_ns)
      fail($sformatf("pulse %0d at %.4f ms from T(%0d), expected %.4f ms, off by %.3f ns, tolerance %.3f ns",
                     k, placed / TICKS_PER_MS, k, offset / TICKS_PER_MS, error_ns, pulse_tol_ns));
  endtask

  // after a cold start the code loop still holds part of the handover's code phase error, which
  // a first-order loop of bandwidth B takes out as exp(-4 B t)
  function automatic real epoch_tolerance(input longint at);
    real elapsed_s;
    if (!cold) return bias_tol_ns;
    elapsed_s = real'(at - handover_tick) * TICK_NS * 1e-9;
    return bias_tol_ns + handover_error_ns * $exp(-4.0 * chain_real("dll_bandwidth_hz") * elapsed_s);
  endfunction

  task automatic load_scenario();
    if (!$value$plusargs("scenario=%s", scenario_name)) $fatal(1, "no +scenario= given");
    if (!$value$plusargs("out=%s", out_dir)) $fatal(1, "no +out= given");
    if (chain_load($sformatf("%s/chain_%s.txt", out_dir, scenario_name)) != 0)
      $fatal(1, "cannot read %s/chain_%s.txt", out_dir, scenario_name);
    cold = $test$plusargs("cold");
    period_cut_run = $test$plusargs("period_cut");
    channel = int'(chain_param("channel"));
    prn = int'(chain_param("prn"));
    mode = int'(chain_param("mode"));
    period_ms = int'(chain_param("period_ms"));
    cable_ps = int'(chain_param("cable_ps"));
    user_ps = int'(chain_param("user_ps"));
    width = int'(chain_param("width"));
    aid_gain = int'(chain_param("aid_gain"));
    aid_ref = int'(chain_param("aid_ref"));
    spi_cmd = int'(chain_param("spi_cfg")) >> 8;
    valid_epochs = int'(chain_param("valid_epochs"));
    bias_tol_ns = chain_real("bias_tol_ns");
    watchdog = chain_param("watchdog_clocks");
    fifo_fill_ms = int'(chain_param("fifo_fill_ms"));
    period_ticks = longint'(period_ms) * TICKS_PER_MS;
    if (period_cut_run) begin
      cut_period_ms = int'(chain_param("cut_period_ms"));
      cut_period_ticks = longint'(cut_period_ms) * TICKS_PER_MS;
      cut_step_armed = chain_param("cut_step_armed") != 0;
      cut_step_ticks = int'(chain_param("cut_step_ticks"));

      // the signal and clock truth take the receiver's tick as time, so only a zero step keeps
      // them true
      if (cut_step_ticks != 0)
        $fatal(1, "time step of %0d ticks: the chain truth has no time step", cut_step_ticks);
    end
    width_expected = width == 0 ? 1 : width;
    if (width_expected > 40920 * period_ms) width_expected = 40920 * period_ms;
  endtask

  task automatic configure();
    // a cold start waits for the handover in holdover, which sends the centre word every epoch
    configure_loops(cold ? 32'd1 : 32'(mode));
    reg_write(`MW_REG_IRQ_ENABLE, (32'd1 << `MW_IRQ_PPS_POSTED) | (32'd1 << `MW_IRQ_EPOCH));
    write_code(channel, prn);
    if (!cold) reg_write(window(channel) + `MW_CH_CTRL, 32'd1);
  endtask

  // warm start from the truth at a sample tick a little ahead
  task automatic warm_start();
    longint at;
    int chip;
    int fraction;
    longint transmit_epoch;
    int carrier_word;
    int code_word;
    at = ((tick_now() + 2000) / CLOCKS_PER_SAMPLE) * CLOCKS_PER_SAMPLE;
    chain_init(at, chip, fraction, transmit_epoch, carrier_word, code_word);
    $display("warm start at tick %0d: chip %0d fraction 0x%08h tx %0d carrier 0x%08h code 0x%08h",
             at, chip, fraction, transmit_epoch, carrier_word, code_word);
    write_start(channel, at, chip, fraction, transmit_epoch, carrier_word, code_word);
    start_cycle = cycle;
  endtask

  task automatic wait_lock();
    logic [31:0] status;
    longint started = start_cycle;
    longint limit = longint'(chain_param("lock_timeout_ms")) * TICKS_PER_MS;
    forever begin
      wait_clocks(TICKS_PER_MS / 10);
      reg_read(window(channel) + `MW_CH_STATUS, status);
      if (status[1]) break;
      if (cycle - started > limit) begin
        expect_that(0, $sformatf("no phase lock within %0d ms (status 0x%08h)",
                                 chain_param("lock_timeout_ms"), status));
        $fatal(1, "no lock");
      end
    end
    lock_ms = real'(cycle - started) / TICKS_PER_MS;
    expect_that(status[0], "channel not running at lock");
    $display("phase lock after %.1f ms, channel status 0x%08h", lock_ms, status);

    // the FIFO fill runs while the code loop settles
    if (fifo_fill_ms > 0) fill_fifo();

    // the code loop starts exactly on the signal and needs a few tenths of a second to settle
    while (cycle - started < longint'(chain_param("settle_ms")) * TICKS_PER_MS) begin
      wait_clocks(1000);
      if (cold) begin
        reg_read(window(channel) + `MW_CH_STATUS, status);
        expect_that(status[1], $sformatf("phase lock lost %.1f ms after the start (status 0x%08h)",
                                         real'(cycle - started) / TICKS_PER_MS, status));
      end
    end
  endtask

  // schedule, then the prediction once an epoch has been solved without one
  task automatic start_schedule();
    start_tick = (tick_now() + 2 * TICKS_PER_MS) & MASK48;
    write_schedule(start_tick);
  endtask

  task automatic commit_prediction();
    t_ref = boundary(commit_k);
    chain_prediction(t_ref, pred_c0, pred_c1, pred_c2);
    pred_c0 += pred_offset;
    write_prediction(channel, pred_c0, pred_c1, pred_c2, t_ref);
    pred_committed = 1;
  endtask

  // an epoch's index, solution status, tick against its boundary, bias and raw bias
  task automatic read_epoch(output int k, output logic [31:0] sol_status, output longint sol_tick,
                            output longint bias, output longint raw_bias);
    logic [31:0] count;
    longint expected_tick;
    reg_read(`MW_REG_SOL_COUNT, count);
    k = int'(count) - 1;
    last_epoch_k = k;
    reg_read(`MW_REG_SOL_STATUS, sol_status);
    reg_read64(`MW_REG_SOL_TICK_LO, sol_tick);
    reg_read64(`MW_REG_BIAS_LO, bias);
    reg_read64(`MW_REG_RAW_BIAS_LO, raw_bias);
    expected_tick = sample_at_or_after(boundary(k));
    expect_that(sol_tick == expected_tick,
                $sformatf("epoch %0d tick %0d, expected %0d", k, sol_tick, expected_tick));
  endtask

  // one solved epoch: validity, epoch tick, and the bias against the oscillator's true bias
  task automatic handle_epoch();
    logic [31:0] status;
    logic [31:0] resid_status;
    longint sol_tick;
    longint bias;
    longint raw_bias;
    longint toffs;
    longint resid;
    int k;
    real truth;
    real error_ns;
    longint prediction_tick;
    read_epoch(k, status, sol_tick, bias, raw_bias);

    // the prediction is taken at the epoch tick less the raw bias of the last valid epoch
    prediction_tick = (sol_tick - ((kept_raw_bias + 64'sh8000_0000) >>> 32)) & MASK48;
    if (status[24]) kept_raw_bias = raw_bias;
    reg_read64(`MW_REG_TOFFS_LO, toffs);
    reg_read64(window(channel) + `MW_CH_RESID_LO, resid);
    reg_read(window(channel) + `MW_CH_RESID_STATUS, resid_status);
    epoch_valid[k] = status[24];
    if (k < first_valid_k) begin
      expect_that(!status[24], $sformatf("epoch %0d valid without a committed prediction", k));
      return;
    end
    expect_that(status[24], $sformatf("epoch %0d not valid (SOL_STATUS 0x%08h)", k, status));
    expect_that(status[19:16] == 1 && status[11:0] == 12'(1 << channel),
                $sformatf("epoch %0d used set 0x%08h", k, status));
    expect_that(resid_status[1:0] == 2'b11,
                $sformatf("epoch %0d residual status 0x%08h", k, resid_status));
    expect_that(toffs == 0 && raw_bias == bias && resid == bias,
                $sformatf("epoch %0d: one satellite gives bias %0h raw %0h residual %0h offset %0h",
                          k, bias, raw_bias, resid, toffs));
    truth = chain_true_residual(pred_c0, pred_c1, pred_c2, t_ref, sol_tick, prediction_tick);
    epoch_truth[k] = truth;
    error_ns = (real'(bias) / 4294967296.0 - truth) * TICK_NS;
    epochs_checked++;
    bias_err_sum += error_ns;
    bias_err_sum2 += error_ns * error_ns;
    if ((error_ns < 0 ? -error_ns : error_ns) > bias_err_max)
      bias_err_max = error_ns < 0 ? -error_ns : error_ns;
    $display("epoch %0d: tick %0d bias %.4f ticks, true %.4f ticks (clock %.3f ns), error %.3f ns",
             k, sol_tick, real'(bias) / 4294967296.0, truth, chain_bias(sol_tick) * TICK_NS,
             error_ns);
    expect_that((error_ns < 0 ? -error_ns : error_ns) <= epoch_tolerance(sol_tick),
                $sformatf("epoch %0d bias off truth by %.3f ns, tolerance %.3f ns", k, error_ns,
                          epoch_tolerance(sol_tick)));

    // DAC word of this epoch from the read-back bias and the reference integrator
    if (mode == 0) begin
      expected_word.push_back(chain_disc_step(bias, int'(chain_param("kp")),
                                              int'(chain_param("ki")), 'h80000, 0, 'hFFFFF));
      compare_frames();
    end
  endtask

  // code period of the signal seen at a tick, and the position within it, from the truth
  function automatic longint code_period(input longint tick);
    real transmit;
    transmit = real'(tick) - chain_delay(tick);
    return longint'($floor(transmit / real'(TICKS_PER_MS)));
  endfunction

  function automatic real code_within(input longint tick);
    real transmit;
    transmit = real'(tick) - chain_delay(tick);
    return transmit - $floor(transmit / real'(TICKS_PER_MS)) * real'(TICKS_PER_MS);
  endfunction

  // half a period from every code epoch, so no dump or record is in flight
  task automatic wait_mid_period();
    int delay_ticks;
    delay_ticks = int'(real'(TICKS_PER_MS / 2) - code_within(tick_now()));
    if (delay_ticks < 1000) delay_ticks += TICKS_PER_MS;
    wait_clocks(delay_ticks);
  endtask

  task automatic drain_fifo(output logic [31:0] words[$]);
    logic [31:0] level;
    logic [31:0] word;
    words.delete();
    reg_read(`MW_REG_FIFO_LEVEL, level);
    repeat (int'(level)) begin
      reg_read(`MW_REG_FIFO_DATA, word);
      words.push_back(word);
    end
  endtask

  // whole records of the tracked channel; raw ones also carry consecutive transmit epochs
  task automatic check_records(input logic [31:0] words[$], input int record_type,
                               input logic [3:0] generation, input longint first_tx,
                               output int records);
    int index = 0;
    int length;
    int kind;
    longint tx;
    longint tx_expected;
    int prompt_i;
    int prompt_q;
    records = 0;
    while (index < words.size()) begin
      kind = int'(words[index][31:28]);
      length = int'(words[index][19:16]);
      checks++;
      if (words[index] == 0 || words[index][27:24] != 4'(channel) ||
          words[index][23:20] != generation ||
          !(kind == TYPE_RAW && length == RAW_WORDS || kind == TYPE_NAV && length == NAV_WORDS) ||
          record_type != 0 && kind != record_type) begin
        fail($sformatf("word %0d: record header 0x%08h, expected type %0d channel %0d generation %0d",
                       index, words[index], record_type, channel, generation));
        return;
      end
      if (index + length > words.size()) begin
        fail($sformatf("word %0d: record of %0d words cut off at %0d words", index, length,
                       words.size()));
        return;
      end
      tx = {words[index][15:0], words[index+1]};
      if (kind == TYPE_RAW) begin
        tx_expected = (first_tx + longint'(records) * TICKS_PER_MS) & MASK48;
        expect_that(tx == tx_expected,
                    $sformatf("raw record %0d transmit epoch %0d, expected %0d", records, tx,
                              tx_expected));
        for (int word = 2; word < RAW_WORDS; word++)
          expect_that($signed(words[index+word]) >= -131072 && $signed(words[index+word]) < 131072,
                      $sformatf("raw record %0d word %0d 0x%08h is not an 18-bit sum", records,
                                word, words[index+word]));
        prompt_i = $signed(words[index+4]);
        prompt_q = $signed(words[index+5]);
        expect_that((prompt_i < 0 ? -prompt_i : prompt_i) > (prompt_q < 0 ? -prompt_q : prompt_q),
                    $sformatf("raw record %0d of a locked channel: IP %0d QP %0d", records,
                              prompt_i, prompt_q));
      end
      index += length;
      records++;
    end
  endtask

  // raw records with no host reads until the FIFO is full and drops them
  task automatic fill_fifo();
    logic [31:0] status;
    logic [31:0] level;
    logic [31:0] drops;
    logic [31:0] irq_status;
    logic [31:0] words[$];
    logic [3:0] generation;
    longint first_period;
    longint periods;
    int records = 0;
    int records_read;
    int level_expected = 0;
    int drops_expected = 0;

    reg_read(window(channel) + `MW_CH_STATUS, status);
    generation = status[7:4];
    wait_mid_period();
    reg_read(`MW_REG_FIFO_DROPS, drops);
    reg_read(`MW_REG_IRQ_STATUS, irq_status);
    expect_that(drops == 0 && !irq_status[`MW_IRQ_FIFO_DROP],
                $sformatf("FIFO_DROPS %0d, `MW_IRQ_STATUS 0x%08h before the FIFO filled", drops,
                          irq_status));

    // navigation-bit records pushed so far leave before the raw ones start
    reg_write(`MW_REG_NAV_RAW, 32'd1 << channel);
    first_period = code_period(tick_now());
    drain_fifo(words);
    check_records(words, TYPE_NAV, generation, 0, records_read);
    reg_read(`MW_REG_FIFO_LEVEL, level);
    expect_that(level == 0, $sformatf("FIFO_LEVEL %0d after the drain", level));
    expect_that(code_period(tick_now()) == first_period, "drain ran past a code epoch");
    $display("fifo: raw records from code period %0d, %0d navigation-bit records drained first",
             first_period, records_read);

    // each code epoch pushes one 8-word record, accepted whole while 8 words are free
    repeat (fifo_fill_ms) begin
      wait_mid_period();
      periods = code_period(tick_now()) - first_period;
      while (records < periods) begin
        records++;
        if (FIFO_WORDS - level_expected >= RAW_WORDS) level_expected += RAW_WORDS;
        else drops_expected++;
      end
      reg_read(`MW_REG_FIFO_LEVEL, level);
      reg_read(`MW_REG_FIFO_DROPS, drops);
      reg_read(`MW_REG_IRQ_STATUS, irq_status);
      expect_that(level == level_expected,
                  $sformatf("FIFO_LEVEL %0d after %0d raw records, expected %0d", level, records,
                            level_expected));
      expect_that(drops == drops_expected,
                  $sformatf("FIFO_DROPS %0d after %0d raw records, expected %0d", drops, records,
                            drops_expected));
      expect_that(irq_status[`MW_IRQ_FIFO_DROP] == (drops_expected > 0),
                  $sformatf("`MW_IRQ_STATUS 0x%08h after %0d raw records, %0d dropped", irq_status,
                            records, drops_expected));
    end
    expect_that(level_expected == FIFO_WORDS && drops_expected > 0,
                $sformatf("%0d ms of raw records do not overfill the FIFO", fifo_fill_ms));
    $display("fifo: %0d raw records, level %0d, %0d dropped", records, level, drops);

    // drain with raw records off; the oldest records are the ones kept
    reg_write(`MW_REG_NAV_RAW, 32'd0);
    drain_fifo(words);
    expect_that(words.size() == level_expected,
                $sformatf("%0d words drained, expected %0d", words.size(), level_expected));
    check_records(words, TYPE_RAW, generation, (first_period * TICKS_PER_MS) & MASK48,
                  records_read);
    reg_read(`MW_REG_FIFO_LEVEL, level);
    expect_that(level == 0, $sformatf("FIFO_LEVEL %0d after draining the full FIFO", level));
    reg_read(`MW_REG_FIFO_DATA, status);
    expect_that(status == 0, $sformatf("empty FIFO reads 0x%08h", status));
    reg_write(`MW_REG_IRQ_STATUS, 32'd1 << `MW_IRQ_FIFO_DROP);
    reg_read(`MW_REG_IRQ_STATUS, irq_status);
    expect_that(!irq_status[`MW_IRQ_FIFO_DROP],
                $sformatf("`MW_IRQ_STATUS 0x%08h after clearing FIFO_DROP", irq_status));
    $display("fifo: %0d whole raw records drained, %0d words", records_read, words.size());
  endtask

  // acquisition: one search through the registers, checked against the reference model
  longint acq_result[string];
  longint acq_expect[string];
  longint acq_capture_tick[$];
  string acq_capture_kind[$];
  int acq_carr_aid;
  int acq_code_aid;
  bit acq_target_off = 0;

  task automatic acq_configure();
    reg_write(`MW_REG_ACQ_CFG, 32'(channel) | (32'(chain_param("acq_scale")) << `MW_ACQ_CFG_SCALE_LSB) |
              (32'(chain_param("acq_attempts")) << `MW_ACQ_CFG_ATTEMPTS_LSB) |
              (32'd1 << `MW_ACQ_CFG_HANDOVER));
    reg_write(`MW_REG_ACQ_IF, 32'(chain_param("acq_if")));
    reg_write(`MW_REG_ACQ_DOPP, 32'(chain_param("acq_dopp")));
    reg_write(`MW_REG_ACQ_RATIO, 32'(chain_param("acq_ratio")));
    reg_write(`MW_REG_ACQ_DWELL, 32'(chain_param("acq_dwell")));
  endtask

  task automatic acq_read_results();
    logic [31:0] value;
    longint wide;
    reg_read(`MW_REG_ACQ_STATUS, value);
    acq_result["status"] = value;
    reg_read(`MW_REG_ACQ_PEAK, value);
    acq_result["peak"] = value;
    reg_read(`MW_REG_ACQ_SECOND, value);
    acq_result["second"] = value;
    reg_read(`MW_REG_ACQ_CELL, value);
    acq_result["cell"] = value;
    reg_read64(`MW_REG_ACQ_NOISE_LO, wide);
    acq_result["noise"] = wide;
    reg_read(`MW_REG_ACQ_DWELL_PEAK, value);
    acq_result["dwell_peak"] = value;
    reg_read(`MW_REG_ACQ_DWELL_CELL, value);
    acq_result["dwell_cell"] = value;
    reg_read64(`MW_REG_ACQ_CAPT_LO, wide);
    acq_result["capt"] = wide;
    reg_read(`MW_REG_ACQ_HO_CARR, value);
    acq_result["ho_carr"] = value;
    reg_read(`MW_REG_ACQ_HO_CODE, value);
    acq_result["ho_code"] = value;
    reg_read(`MW_REG_ACQ_HO_CHIP, value);
    acq_result["ho_chip"] = value;
    reg_read(`MW_REG_ACQ_HO_FRAC, value);
    acq_result["ho_frac"] = value;
    reg_read64(`MW_REG_ACQ_HO_START_LO, wide);
    acq_result["ho_start"] = wide;
    reg_read64(`MW_REG_ACQ_HO_TX_LO, wide);
    acq_result["ho_tx"] = wide;
    reg_read(`MW_REG_ACQ_CLOCKS, value);
    acq_result["clocks"] = value;
  endtask

  // samples fed since the start command, the capture ticks seen and the configuration, for the model
  task automatic acq_write_capture(input string path);
    int fd;
    string line;
    fd = $fopen(path, "w");
    if (fd == 0) $fatal(1, "cannot write %s", path);
    $fdisplay(fd, "prn %0d", prn);
    $fdisplay(fd, "groups %0d", `MW_ACQ_GROUPS);
    $fdisplay(fd, "bins %0d", `MW_ACQ_BINS);
    $fdisplay(fd, "ms %0d", `MW_ACQ_MS);
    $fdisplay(fd, "channel %0d", channel);
    $fdisplay(fd, "scale %0d", chain_param("acq_scale"));
    $fdisplay(fd, "attempts %0d", chain_param("acq_attempts"));
    $fdisplay(fd, "handover 1");
    $fdisplay(fd, "touched %0d", acq_target_off);
    $fdisplay(fd, "if_word %0d", chain_param("acq_if"));
    $fdisplay(fd, "dopp %0d", chain_param("acq_dopp"));
    $fdisplay(fd, "ratio %0d", chain_param("acq_ratio"));
    $fdisplay(fd, "dwell %0d", chain_param("acq_dwell"));
    $fdisplay(fd, "carr_aid %0d", acq_carr_aid);
    $fdisplay(fd, "code_aid %0d", acq_code_aid);
    $fdisplay(fd, "first_tick %0d", acq_first_tick);
    foreach (acq_capture_tick[index])
      $fdisplay(fd, "capture_%0d_%s %0d", index, acq_capture_kind[index], acq_capture_tick[index]);
    $fdisplay(fd, "start_tick %0d", acq_result["ho_start"]);
    $fdisplay(fd, "samples %0d", acq_samples.size());
    line = "";
    foreach (acq_samples[index]) begin
      line = {line, string'(8'h30 + 8'(acq_samples[index]))};
      if (line.len() == 64) begin
        $fdisplay(fd, "%s", line);
        line = "";
      end
    end
    if (line.len() > 0) $fdisplay(fd, "%s", line);
    $fclose(fd);
  endtask

  task automatic acq_model(input int search);
    string capture_path;
    string expect_path;
    string key;
    longint value;
    int fd;
    int status;
    capture_path = $sformatf("%s/acq_search%0d.txt", out_dir, search);
    expect_path = $sformatf("%s/acq_expect%0d.txt", out_dir, search);
    acq_write_capture(capture_path);
    status = $system($sformatf(
        "PYTHONPATH=dv/model python3 dv/model/gen_cold.py --expect %s --result %s > %s/acq_model%0d.log 2>&1",
        capture_path, expect_path, out_dir, search));
    if (status != 0) $fatal(1, "acquisition model failed (%0d), see %s/acq_model%0d.log", status, out_dir, search);
    acq_expect.delete();
    fd = $fopen(expect_path, "r");
    if (fd == 0) $fatal(1, "no model result %s", expect_path);
    while ($fscanf(fd, "%s %h", key, value) == 2) acq_expect[key] = value;
    $fclose(fd);
    if (!acq_expect.exists("sequence") || acq_expect["sequence"] != 1)
      fail($sformatf("search %0d: captures seen do not follow the model's decisions (see %s)", search,
                     expect_path));
  endtask

  task automatic acq_compare(input int search, input string key);
    checks++;
    if (!acq_expect.exists(key)) begin
      fail($sformatf("search %0d: the model gives no %s", search, key));
      return;
    end
    if (acq_result[key] != acq_expect[key])
      fail($sformatf("search %0d: %s 0x%0h, model 0x%0h", search, key, acq_result[key],
                     acq_expect[key]));
  endtask

  task automatic acq_search(input longint write_tick, output longint write_at);
    logic [31:0] status;
    logic [31:0] irq_status;
    logic [31:0] low;
    logic [31:0] high;
    longint capt;
    longint last_capt = 0;
    longint elapsed;
    bit first_poll = 1;
    string keys[$];
    acq_searches++;
    acq_capture_tick.delete();
    acq_capture_kind.delete();
    if (write_tick >= 0) begin
      if (write_tick - tick_now() < 8) $fatal(1, "search start tick %0d already passed", write_tick);
      wait_clocks(int'(write_tick - tick_now()));
    end

    // start, then follow the captures until the engine is idle
    acq_samples.delete();
    acq_recording = 1;
    write_at = tick_now();
    reg_write(`MW_REG_ACQ_CMD, 32'd1 << `MW_ACQ_CMD_START);
    forever begin
      wait_clocks(500);
      reg_read(`MW_REG_ACQ_STATUS, status);
      reg_read(`MW_REG_ACQ_CAPT_LO, low);
      reg_read(`MW_REG_ACQ_CAPT_HI, high);
      capt = {high[15:0], low};
      if (first_poll)
        expect_that(status[`MW_ACQ_ST_BUSY] && !status[`MW_ACQ_ST_DONE],
                    $sformatf("search %0d: ACQ_STATUS 0x%08h after the start", acq_searches, status));
      first_poll = 0;
      if (capt != last_capt) begin
        acq_capture_tick.push_back(capt);
        acq_capture_kind.push_back(status[13:12] == `MW_ACQ_DWELL ? "dwell" : "main");
        last_capt = capt;
      end
      if (!status[`MW_ACQ_ST_BUSY]) break;
    end
    acq_recording = 0;
    elapsed = tick_now() - write_at;
    acq_read_results();
    reg_read(`MW_REG_IRQ_STATUS, irq_status);
    expect_that(irq_status[`MW_IRQ_ACQ_DONE],
                $sformatf("search %0d: `MW_IRQ_STATUS 0x%08h without ACQ_DONE", acq_searches, irq_status));
    reg_write(`MW_REG_IRQ_STATUS, 32'd1 << `MW_IRQ_ACQ_DONE);
    $display("search %0d: start at tick %0d, captures %p %p, ACQ_STATUS 0x%08h, %0d clocks",
             acq_searches, write_at, acq_capture_kind, acq_capture_tick, acq_result["status"],
             acq_result["clocks"]);
    $display("search %0d: peak %0d second %0d cell 0x%08h noise %0d dwell %0d cell 0x%08h",
             acq_searches, acq_result["peak"], acq_result["second"], acq_result["cell"],
             acq_result["noise"], acq_result["dwell_peak"], acq_result["dwell_cell"]);
    $display("search %0d: handover carrier 0x%08h code 0x%08h chip %0d fraction 0x%08h start %0d tx %0d",
             acq_searches, acq_result["ho_carr"], acq_result["ho_code"], acq_result["ho_chip"],
             acq_result["ho_frac"], acq_result["ho_start"], acq_result["ho_tx"]);

    // captures: sample ticks after the start, the last one the register's
    expect_that(acq_capture_tick.size() > 0, $sformatf("search %0d: no capture seen", acq_searches));
    foreach (acq_capture_tick[index])
      expect_that(acq_capture_tick[index] % CLOCKS_PER_SAMPLE == 0 &&
                  acq_capture_tick[index] > write_at && acq_capture_tick[index] < tick_now(),
                  $sformatf("search %0d: capture at tick %0d", acq_searches,
                            acq_capture_tick[index]));
    expect_that(acq_capture_tick.size() == 0 || acq_result["capt"] == acq_capture_tick[$],
                $sformatf("search %0d: ACQ_CAPT %0d", acq_searches, acq_result["capt"]));
    expect_that(acq_result["clocks"] > 0 && acq_result["clocks"] <= elapsed,
                $sformatf("search %0d: ACQ_CLOCKS %0d for %0d clocks seen", acq_searches,
                          acq_result["clocks"], elapsed));

    // status and every result against the model on the same samples
    acq_model(acq_searches);
    expect_that(acq_result["status"][1:0] == 2'b10 && acq_result["status"][3] == 0 &&
                acq_result["status"][5] == 0 && acq_result["status"][13:12] == `MW_ACQ_IDLE,
                $sformatf("search %0d: ACQ_STATUS 0x%08h at the end", acq_searches,
                          acq_result["status"]));
    keys = '{"status", "peak", "second", "cell", "noise", "dwell_peak", "dwell_cell", "capt"};
    foreach (keys[index]) acq_compare(acq_searches, keys[index]);
    if (acq_expect.exists("record") && acq_expect["record"] != 0) begin
      keys = '{"ho_carr", "ho_code", "ho_chip", "ho_frac", "ho_start", "ho_tx"};
      foreach (keys[index]) acq_compare(acq_searches, keys[index]);
    end
  endtask

  // handover words against the truth at the start tick
  task automatic acq_check_truth();
    longint start;
    int chip;
    int fraction;
    longint transmit_epoch;
    int carrier_word;
    int code_word;
    real error_chips;
    longint carrier_error;
    longint code_error;
    start = acq_result["ho_start"];
    chain_init(start, chip, fraction, transmit_epoch, carrier_word, code_word);
    error_chips = real'(acq_result["ho_chip"]) + real'(acq_result["ho_frac"]) / 4294967296.0 -
        real'(chip) - real'(unsigned'(fraction)) / 4294967296.0;
    if (error_chips > 511.5) error_chips -= 1023.0;
    if (error_chips < -511.5) error_chips += 1023.0;
    carrier_error = longint'($signed(32'(acq_result["ho_carr"] + acq_carr_aid - carrier_word)));
    code_error = longint'($signed(32'(acq_result["ho_code"] + acq_code_aid - code_word)));
    $display("handover against truth at tick %0d: chip %0d.%08h true %0d.%08h, error %.3f chips, carrier %0d code %0d word units",
             start, acq_result["ho_chip"], acq_result["ho_frac"], chip, fraction, error_chips,
             carrier_error, code_error);
    expect_that(acq_result["ho_tx"] == ((start - 80 * acq_result["ho_chip"]) & MASK48),
                $sformatf("ACQ_HO_TX %0d for start %0d chip %0d", acq_result["ho_tx"], start,
                          acq_result["ho_chip"]));
    handover_tick = start;
    handover_error_ns = (error_chips < 0 ? -error_chips : error_chips) * 1e9 / 1.023e6;
    expect_that((error_chips < 0 ? -error_chips : error_chips) <= 0.5,
                $sformatf("handover code phase %.3f chips off truth", error_chips));
    expect_that((carrier_error < 0 ? -carrier_error : carrier_error) <= 131200,
                $sformatf("handover carrier word %0d off truth, more than a bin", carrier_error));
    expect_that((code_error < 0 ? -code_error : code_error) <= 90,
                $sformatf("handover code word %0d off truth", code_error));
  endtask

  // host correction of the transmit epoch: the true transmit time of chip 0 of the handover's
  // code period, from the true transmit time at the start tick
  task automatic apply_txcorr();
    logic [31:0] status;
    real phase;
    real truth;
    real epoch;
    longint true_epoch;
    longint correction;
    phase = 80.0 * (real'(acq_result["ho_chip"]) + real'(acq_result["ho_frac"]) / 4294967296.0);
    truth = real'(acq_result["ho_start"]) - chain_delay(acq_result["ho_start"]);
    epoch = (truth - phase) / real'(TICKS_PER_MS);
    true_epoch = longint'($floor(epoch + 0.5)) * TICKS_PER_MS;
    correction = true_epoch - acq_result["ho_tx"];
    $display("transmit-epoch correction %0d ticks to epoch %0d (%.2f ticks of code phase error)",
             correction, true_epoch, truth - phase - real'(true_epoch));
    expect_that(correction >= -64'sh8000_0000 && correction <= 64'sh7FFF_FFFF,
                $sformatf("transmit-epoch correction %0d does not fit TXCORR", correction));
    reg_write(window(channel) + `MW_CH_TXCORR, 32'(correction));
    reg_read(window(channel) + `MW_CH_STATUS, status);
    reg_write(window(channel) + `MW_CH_CMD, 32'd4 | (status & 32'hF0));
    repeat (4) @(posedge clk);
    reg_read(window(channel) + `MW_CH_STATUS, status);
    expect_that(!status[`MW_CHS_TXC_REFUSED], "transmit-epoch correction refused for its generation");
  endtask

  task automatic channel_status(output logic [31:0] status);
    reg_read(window(channel) + `MW_CH_STATUS, status);
  endtask

  // search with the aid in force up to the handover, checked against the model and the truth
  task automatic cold_search(output logic [31:0] status_before);
    logic [31:0] value;
    logic [31:0] status_after;
    logic [31:0] irq_status;
    longint write_at;
    longint probe_write;
    longint probe_span;
    longint base;
    longint offset;
    longint target_start;
    real target_ticks;
    real distance;

    expect_that(chain_param("acq_groups") == `MW_ACQ_GROUPS &&
                chain_param("acq_bins") == `MW_ACQ_BINS && chain_param("acq_ms") == `MW_ACQ_MS,
                $sformatf("scenario sizes %0d/%0d/%0d, build %0d/%0d/%0d",
                          chain_param("acq_groups"), chain_param("acq_bins"),
                          chain_param("acq_ms"), `MW_ACQ_GROUPS, `MW_ACQ_BINS, `MW_ACQ_MS));

    // a holdover word away from AID_REF puts a nonzero aid in force
    while (frame_word.size() == 0) wait_clocks(1000);
    wait_clocks(100);
    check_frames();
    reg_read(`MW_REG_CARR_AID, value);
    acq_carr_aid = int'(value);
    reg_read(`MW_REG_CODE_AID, value);
    acq_code_aid = int'(value);
    expect_that(acq_carr_aid != 0 && acq_code_aid != 0,
                $sformatf("aid %0d/%0d in force for the search", acq_carr_aid, acq_code_aid));
    acq_configure();

    // a probe search on the disabled channel drops its handover, and its record gives the timing
    if (chain_param("acq_probe") != 0) begin
      channel_status(status_before);
      acq_target_off = 1;
      acq_search(-1, probe_write);
      acq_target_off = 0;
      expect_that(acq_result["status"][`MW_ACQ_ST_HO_DROP] && !acq_result["status"][`MW_ACQ_ST_HANDOVER],
                  $sformatf("probe search: ACQ_STATUS 0x%08h, the handover is not dropped",
                            acq_result["status"]));
      while (tick_now() < acq_result["ho_start"] + 200) wait_clocks(100);
      channel_status(status_after);
      reg_read(`MW_REG_IRQ_STATUS, irq_status);
      expect_that(!status_after[0] && status_after[7:4] == status_before[7:4] && status_after[11] && !status_after[8],
                  $sformatf("probe drop: CH_STATUS 0x%08h before 0x%08h", status_after,
                            status_before));
      expect_that(irq_status[`MW_IRQ_HANDOVER_DROP] && !irq_status[`MW_IRQ_START_ERR],
                  $sformatf("probe drop: `MW_IRQ_STATUS 0x%08h", irq_status));
      reg_write(`MW_REG_IRQ_STATUS, 32'd1 << `MW_IRQ_HANDOVER_DROP);
      probe_span = acq_result["ho_start"] - probe_write;

      // time the next start so that the start tick finds the code near chip 1,022
      target_ticks = chain_real("acq_target_chip") * 80.0;
      base = tick_now() + 5000;
      distance = target_ticks - code_within(base + probe_span);
      if (distance < 0) distance += real'(TICKS_PER_MS);
      target_start = base + longint'(distance);
      offset = (probe_write - target_start) % CLOCKS_PER_SAMPLE;
      if (offset < 0) offset += CLOCKS_PER_SAMPLE;
      target_start += offset;
      $display("probe: %0d ticks from the start command to the start tick; next start at %0d",
               probe_span, target_start);
    end else begin
      target_start = -1;
    end

    // the search that hands over
    reg_write(window(channel) + `MW_CH_CTRL, 32'd1);
    channel_status(status_before);
    acq_search(target_start, write_at);
    expect_that(acq_result["status"][2] && acq_result["status"][4],
                $sformatf("no detection and handover: ACQ_STATUS 0x%08h", acq_result["status"]));
    acq_check_truth();
    if (chain_param("acq_probe") != 0) begin
      $display("wrap: start tick %0d, predicted %0d, handover chip %0d", acq_result["ho_start"],
               write_at + probe_span, acq_result["ho_chip"]);
      expect_that(acq_result["ho_chip"] >= 1020 || acq_result["ho_chip"] <= 2,
                  $sformatf("handover chip %0d is not near the wrap", acq_result["ho_chip"]));
    end
  endtask

  // cold start: search and handover, lock, correction, then steering
  task automatic cold_start();
    logic [31:0] value;
    logic [31:0] status_before;
    logic [31:0] status_after;
    logic [31:0] irq_status;
    int count_before;
    int count_now;

    cold_search(status_before);
    while (tick_now() < acq_result["ho_start"] + 200) wait_clocks(100);
    check_handover_start(status_before, status_after, irq_status);
    wait_lock();
    apply_txcorr();

    // steering from the next edge, then the solution follows the pulses
    reg_write(`MW_REG_MODE, 32'(mode));
    reg_read(`MW_REG_SOL_COUNT, value);
    count_before = int'(value);
    do begin
      wait_clocks(5000);
      reg_read(`MW_REG_SOL_COUNT, value);
      count_now = int'(value);
    end while (count_now < count_before + 3);
    wait_clocks(3000);
    reg_read(`MW_REG_DISC_STATUS, value);
    expect_that(value[0] == 0 && value[4] == 0,
                $sformatf("DISC_STATUS 0x%08h three epochs after the mode write", value));
    follow_pulses();
    first_valid_k = 1 << 30;
  endtask

  // the channel running on the handover in the next generation, with no drop or start error
  task automatic check_handover_start(input logic [31:0] status_before, output logic [31:0] status,
                                      output logic [31:0] irq_status);
    start_cycle = cycle - (tick_now() - acq_result["ho_start"]);
    channel_status(status);
    reg_read(`MW_REG_IRQ_STATUS, irq_status);
    // bit 11 is sticky, so a probe's drop still shows; a new drop would raise HANDOVER_DROP again
    expect_that(status[`MW_CHS_RUNNING] && status[7:4] == status_before[7:4] + 4'd1 &&
                status[`MW_CHS_HO_DROP] == status_before[`MW_CHS_HO_DROP] &&
                !status[`MW_CHS_START_ERR],
                $sformatf("handover start: CH_STATUS 0x%08h, before 0x%08h", status, status_before));
    expect_that(!irq_status[`MW_IRQ_HANDOVER_DROP] && !irq_status[`MW_IRQ_START_ERR],
                $sformatf("handover start: `MW_IRQ_STATUS 0x%08h", irq_status));
  endtask

  // take over the pulses once the next edge is posted, so every later posting is handled
  task automatic follow_pulses();
    int pulse;
    logic [31:0] low;
    logic [31:0] high;
    logic [31:0] irq_status;
    longint edge_tick;
    pulse = pulses;
    while (pulses == pulse) wait_clocks(100);
    pulse = pulses;
    do begin
      wait_clocks(1000);
      reg_read(`MW_REG_EDGE_LO, low);
      reg_read(`MW_REG_EDGE_HI, high);
      edge_tick = {high[15:0], low};
    end while (edge_tick <= pps_rise_tick);
    reg_read(`MW_REG_IRQ_STATUS, irq_status);
    check_faults(irq_status);
    reg_write(`MW_REG_IRQ_STATUS, irq_status);
    postings = pulse;
    handle_posting();
    pulse_tracking = 1;
    $display("pulses followed from pulse %0d", pulse + 1);
  endtask

  // early sample while a handover waits, then the lagged channel up to a host start
  task automatic early_handover();
    logic [31:0] status_before;
    logic [31:0] status;
    logic [31:0] handover_status;
    logic [31:0] irq_status;
    logic [31:0] sol_status;
    logic [31:0] resid_status;
    logic [31:0] value;
    longint start;
    longint early;
    longint start_sample;
    longint sol_tick;
    longint bias;
    longint raw_bias;
    longint at;
    bit restore;
    int slots;
    int k;
    int epochs_seen = 0;
    int chip;
    int fraction;
    longint transmit_epoch;
    int carrier_word;
    int code_word;

    cold_search(status_before);
    start = acq_result["ho_start"];
    if (sample_at_or_after(start) != start) $fatal(1, "start tick %0d is not a sample tick", start);

    // early sample four clocks after the one before, and with restore the next six clocks later
    slots = int'(chain_param("cadence_early_slots"));
    restore = chain_param("cadence_restore") != 0;
    if (restore && slots < 2) $fatal(1, "a restored cadence needs the early sample two slots ahead");
    early = start - longint'(slots) * CLOCKS_PER_SAMPLE - 1;
    if (early - 4 - tick_now() < 8) $fatal(1, "early sample tick %0d already passed", early);
    sample_spacing[early-4] = 4;
    if (restore) sample_spacing[early] = 6;
    start_sample = restore ? start : start + 4;
    $display("early sample at tick %0d, %0d clocks after the handover sample; start tick %0d, start sample at %0d",
             early, early - (start - 1024 * CLOCKS_PER_SAMPLE), start, start_sample);

    // the start: running on the handover, marked, and the early sample seen as a cadence error
    while (tick_now() < start_sample + 200) wait_clocks(100);
    if (sample_at_or_after(start) != start_sample)
      $fatal(1, "samples after tick %0d are not on the planned slots", early);
    check_handover_start(status_before, handover_status, irq_status);
    $display("handover start: CH_STATUS 0x%08h (before 0x%08h), IRQ_STATUS 0x%08h", handover_status,
             status_before, irq_status);
    expect_that(handover_status[`MW_CHS_LAGGED],
                $sformatf("handover start: CH_STATUS 0x%08h, not lagged after the sample at tick %0d while waiting",
                          handover_status, early));
    expect_that(irq_status[`MW_IRQ_CADENCE],
                $sformatf("handover start: `MW_IRQ_STATUS 0x%08h, no cadence error", irq_status));
    reg_write(`MW_REG_IRQ_STATUS, 32'd1 << `MW_IRQ_CADENCE);

    // locked with a committed prediction, and still not measured
    if (valid_epochs > 0) begin
      wait_lock();
      apply_txcorr();
      reg_read(`MW_REG_SOL_COUNT, value);
      commit_k = int'(value) + 1;
      commit_prediction();
      while (epochs_seen < valid_epochs) begin
        take_interrupts(irq_status);
        check_faults(irq_status);
        if (!irq_status[`MW_IRQ_EPOCH]) continue;
        read_epoch(k, sol_status, sol_tick, bias, raw_bias);
        if (k < commit_k) continue;
        reg_read(window(channel) + `MW_CH_RESID_STATUS, resid_status);
        channel_status(status);
        $display("epoch %0d: SOL_STATUS 0x%08h RESID_STATUS 0x%08h CH_STATUS 0x%08h bias 0x%016h",
                 k, sol_status, resid_status, status, bias);
        expect_that(status[`MW_CHS_RUNNING] && status[`MW_CHS_LOCK] && status[`MW_CHS_PRED] &&
                    status[7:4] == handover_status[7:4],
                    $sformatf("epoch %0d: CH_STATUS 0x%08h, not running and locked with a committed prediction",
                              k, status));
        expect_that(status[`MW_CHS_LAGGED],
                    $sformatf("epoch %0d: CH_STATUS 0x%08h, not lagged", k, status));
        expect_that(resid_status[`MW_RES_STATUS_W-1:0] == 0,
                    $sformatf("epoch %0d: RESID_STATUS 0x%08h, the lagged channel is measured", k,
                              resid_status));
        expect_that(!sol_status[24],
                    $sformatf("epoch %0d: SOL_STATUS 0x%08h, valid with the only channel lagged", k,
                              sol_status));
        epochs_seen++;
      end
    end

    // a host start on the present slots removes the mark
    at = sample_at_or_after(tick_now() + 2000);
    chain_init(at, chip, fraction, transmit_epoch, carrier_word, code_word);
    write_start(channel, at, chip, fraction, transmit_epoch, carrier_word, code_word);
    while (tick_now() < at + 200) wait_clocks(100);
    channel_status(status);
    reg_read(`MW_REG_IRQ_STATUS, irq_status);
    $display("host start at tick %0d: CH_STATUS 0x%08h", at, status);
    expect_that(status[`MW_CHS_RUNNING] && !status[`MW_CHS_LAGGED] &&
                status[7:4] == handover_status[7:4] + 4'd1,
                $sformatf("host start: CH_STATUS 0x%08h, expected running and not lagged in generation %0d",
                          status, 4'(handover_status[7:4] + 4'd1)));
    check_faults(irq_status);
    $display("scenario %s: early sample %0d clocks before the start tick, %0d epochs checked",
             scenario_name, start - early, epochs_seen);
  endtask

  // generation alias: the locked channel's enable cleared 15 times, then a start with a commit
  // that brings the generation back to the one in which it locked
  bit restart_watch = 0;
  bit restart_acked = 0;
  bit restart_updated = 0;
  bit update_checked = 0;
  longint restart_dump[11];
  logic [3:0] restart_upd_gen;
  logic [31:0] restart_upd_carr;
  logic [31:0] restart_upd_code;
  longint update_expect[string];

  // first dump taken and first loop words written for the channel once the watch is on
  always @(negedge clk) begin
    #1;
    if (rst_n && restart_watch) begin
      if (!restart_acked && u_dut.u_track_bank.s_dump_ack &&
          int'(u_dut.u_track_bank.s_dump_sel) == channel) begin
        restart_acked = 1;
        restart_dump[0] = longint'(u_dut.u_track_bank.s_dump_gen);
        restart_dump[1] = longint'(u_dut.u_track_bank.s_dump_first);
        restart_dump[2] = longint'($signed(u_dut.u_track_bank.s_dump_ie));
        restart_dump[3] = longint'($signed(u_dut.u_track_bank.s_dump_qe));
        restart_dump[4] = longint'($signed(u_dut.u_track_bank.s_dump_ip));
        restart_dump[5] = longint'($signed(u_dut.u_track_bank.s_dump_qp));
        restart_dump[6] = longint'($signed(u_dut.u_track_bank.s_dump_il));
        restart_dump[7] = longint'($signed(u_dut.u_track_bank.s_dump_ql));
        restart_dump[8] = longint'(u_dut.u_track_bank.s_dump_tx_tick);
        restart_dump[9] = longint'(u_dut.u_track_bank.s_dump_init_carr);
        restart_dump[10] = longint'(u_dut.u_track_bank.s_dump_init_code);
        $display("restart: dump taken at tick %0d, generation %0d first %0d", tick_now(),
                 restart_dump[0], restart_dump[1]);
      end
      if (!restart_updated && u_dut.u_track_bank.s_upd_valid &&
          int'(u_dut.u_track_bank.s_upd_ch) == channel) begin
        restart_updated = 1;
        restart_upd_gen = u_dut.u_track_bank.s_upd_gen;
        restart_upd_carr = u_dut.u_track_bank.s_upd_carr;
        restart_upd_code = u_dut.u_track_bank.s_upd_code;
      end
    end
  end

  // loop words and status of the first dump served after the changes, from the loop model
  task automatic first_update_model(input logic [31:0] stale_status, input logic [31:0] stale_cn0,
                                    input int changes);
    string dump_path;
    string result_path;
    string keys[$];
    string key;
    longint value;
    int fd;
    int status;
    dump_path = $sformatf("%s/gen_alias_dump.txt", out_dir);
    result_path = $sformatf("%s/gen_alias_update.txt", out_dir);
    keys = '{"gen", "first", "ie", "qe", "ip", "qp", "il", "ql", "tx", "init_carr", "init_code"};
    fd = $fopen(dump_path, "w");
    if (fd == 0) $fatal(1, "cannot write %s", dump_path);
    foreach (keys[index]) $fdisplay(fd, "%s %0d", keys[index], restart_dump[index]);
    keys = '{"pll_k1", "pll_k2", "pll_k3", "fll_k1", "fll_k2", "dll_k", "lock_cfg", "cn0_cfg"};
    foreach (keys[index]) $fdisplay(fd, "%s %0d", keys[index], chain_param(keys[index]));
    $fdisplay(fd, "nav_raw 0");
    $fdisplay(fd, "channel %0d", channel);
    $fdisplay(fd, "stored_gen %0d", stale_status[7:4]);
    $fdisplay(fd, "stored_lock %0d", stale_status[`MW_CHS_LOCK]);
    $fdisplay(fd, "stored_bitsync %0d", stale_status[`MW_CHS_BITSYNC]);
    $fdisplay(fd, "stored_cn0 %0d", stale_cn0[15:0]);
    $fdisplay(fd, "changes %0d", changes);
    $fclose(fd);
    status = $system($sformatf(
        "PYTHONPATH=dv/model python3 dv/model/gen_chain.py --first-update %s %s > %s/gen_alias_model.log 2>&1",
        dump_path, result_path, out_dir));
    if (status != 0) $fatal(1, "loop model failed (%0d), see %s/gen_alias_model.log", status, out_dir);
    update_expect.delete();
    fd = $fopen(result_path, "r");
    if (fd == 0) $fatal(1, "no model result %s", result_path);
    while ($fscanf(fd, "%s %h", key, value) == 2) update_expect[key] = value;
    $fclose(fd);
    keys = '{"carr", "code", "lock", "fll", "bitsync", "cn0"};
    foreach (keys[index])
      if (!update_expect.exists(keys[index])) $fatal(1, "model result %s lacks %s", result_path, keys[index]);
  endtask

  // the first dump of the restart seeds from its own init record
  task automatic check_first_update(input logic [3:0] generation, input logic [31:0] carrier_word,
                                    input logic [31:0] code_word, input logic [31:0] stale_status,
                                    input logic [31:0] stale_cn0, input int changes);
    logic [31:0] status;
    logic [31:0] cn0;
    logic [31:0] expected;
    while (!restart_updated) @(negedge clk);
    wait_clocks(4);
    reg_read(window(channel) + `MW_CH_STATUS, status);
    reg_read(window(channel) + `MW_CH_CN0, cn0);
    expect_that(restart_acked && restart_dump[0] == longint'(generation) && restart_dump[1] == 1 &&
                restart_dump[9] == longint'(carrier_word) && restart_dump[10] == longint'(code_word),
                $sformatf("first dump taken after the clears: generation %0d first %0d init 0x%08h 0x%08h, expected dump 0 of generation %0d with init 0x%08h 0x%08h",
                          restart_dump[0], restart_dump[1], restart_dump[9], restart_dump[10],
                          generation, carrier_word, code_word));
    first_update_model(stale_status, stale_cn0, changes);
    $display("restart: first loop words 0x%08h 0x%08h generation %0d, model 0x%08h 0x%08h; CH_STATUS 0x%08h CH_CN0 %0d",
             restart_upd_carr, restart_upd_code, restart_upd_gen, update_expect["carr"],
             update_expect["code"], status, cn0);
    expect_that(restart_upd_gen == generation && restart_upd_carr == 32'(update_expect["carr"]) &&
                restart_upd_code == 32'(update_expect["code"]),
                $sformatf("first loop words of the restart 0x%08h 0x%08h generation %0d, model seeded from the init record 0x%08h 0x%08h generation %0d",
                          restart_upd_carr, restart_upd_code, restart_upd_gen,
                          update_expect["carr"], update_expect["code"], generation));
    expected = (32'd1 << `MW_CHS_RUNNING) | (32'd1 << `MW_CHS_PRED) |
        (32'(generation) << `MW_CHS_GEN_LSB) | (32'(update_expect["lock"]) << `MW_CHS_LOCK) |
        (32'(update_expect["fll"]) << `MW_CHS_FLL) | (32'(update_expect["bitsync"]) << `MW_CHS_BITSYNC);
    expect_that(status == expected && cn0 == 32'(update_expect["cn0"]),
                $sformatf("after the first loop update of the restart: CH_STATUS 0x%08h CH_CN0 %0d, expected 0x%08h and %0d",
                          status, cn0, expected, update_expect["cn0"]));
    update_checked = 1;
  endtask

  // an epoch after the restart: the channel is not measured and no epoch is valid
  task automatic alias_epoch(input logic [3:0] generation, input bit first);
    logic [31:0] sol_status;
    logic [31:0] resid_status;
    logic [31:0] status;
    logic [31:0] cn0;
    logic [31:0] expected;
    longint sol_tick;
    longint bias;
    longint raw_bias;
    int k;
    read_epoch(k, sol_status, sol_tick, bias, raw_bias);
    reg_read(window(channel) + `MW_CH_RESID_STATUS, resid_status);
    reg_read(window(channel) + `MW_CH_STATUS, status);
    reg_read(window(channel) + `MW_CH_CN0, cn0);
    epoch_valid[k] = sol_status[24];
    $display("epoch %0d: SOL_STATUS 0x%08h RESID_STATUS 0x%08h CH_STATUS 0x%08h CH_CN0 %0d bias 0x%016h raw 0x%016h",
             k, sol_status, resid_status, status, cn0, bias, raw_bias);
    expect_that(sol_status == 0,
                $sformatf("epoch %0d: SOL_STATUS 0x%08h, expected 0 with the only channel unlocked",
                          k, sol_status));
    expect_that(resid_status[`MW_RES_STATUS_W-1:0] == 0,
                $sformatf("epoch %0d: RESID_STATUS 0x%08h, expected the channel neither measured nor used",
                          k, resid_status));
    expect_that(bias == 0 && raw_bias == 0,
                $sformatf("epoch %0d: bias 0x%016h raw 0x%016h with no valid epoch since reset", k,
                          bias, raw_bias));
    if (first) begin
      expect_that(k == 0, $sformatf("first epoch after the restart is epoch %0d", k));
      expect_that(!restart_acked, "dump 0 of the restart was taken before epoch 0 was read");
      expected = (32'd1 << `MW_CHS_RUNNING) | (32'd1 << `MW_CHS_PRED) |
          (32'(generation) << `MW_CHS_GEN_LSB);
      expect_that(status == expected && cn0 == 0,
                  $sformatf("epoch %0d before dump 0 of the restart: CH_STATUS 0x%08h CH_CN0 %0d, expected 0x%08h and 0",
                            k, status, cn0, expected));
    end else begin
      expect_that(!status[`MW_CHS_LOCK] && status[7:4] == generation,
                  $sformatf("epoch %0d: CH_STATUS 0x%08h", k, status));
    end
  endtask

  task automatic gen_alias();
    logic [31:0] status;
    logic [31:0] cn0;
    logic [31:0] stale_status;
    logic [31:0] stale_cn0;
    logic [31:0] irq_status;
    logic [31:0] value;
    logic [31:0] expected;
    logic [31:0] new_code;
    logic [3:0] generation;
    longint limit;
    longint at;
    longint new_tx;
    longint bias;
    longint rate;
    int chip;
    int fraction;
    longint transmit_epoch;
    int carrier_word;
    int code_word;
    int new_chip;
    int distance;
    int frames_at_run;
    int epochs_seen = 0;
    int clears;
    real chips;
    clears = int'(chain_param("restart_clears"));

    // lock, bit sync and a C/N0 estimate on the first satellite
    limit = cycle + chain_param("restart_status_timeout_ms") * TICKS_PER_MS;
    forever begin
      wait_clocks(TICKS_PER_MS);
      reg_read(window(channel) + `MW_CH_STATUS, stale_status);
      reg_read(window(channel) + `MW_CH_CN0, stale_cn0);
      if (stale_status[`MW_CHS_LOCK] && stale_status[`MW_CHS_BITSYNC] && stale_cn0[15:0] != 0) break;
      if (cycle > limit) begin
        expect_that(0, $sformatf("no lock, bit sync and C/N0 within %0d ms (CH_STATUS 0x%08h CH_CN0 %0d)",
                                 chain_param("restart_status_timeout_ms"), stale_status, stale_cn0));
        $fatal(1, "no bit sync");
      end
    end
    generation = stale_status[7:4];
    $display("channel %0d in generation %0d: CH_STATUS 0x%08h CH_CN0 %0d at %.1f ms", channel,
             generation, stale_status, stale_cn0, real'(cycle - start_cycle) / TICKS_PER_MS);

    // schedule, away from the channel's code epochs so that no dump is in service
    wait_mid_period();
    start_tick = (tick_now() + chain_param("restart_run_lead_us") * TICKS_PER_MS / 1000) & MASK48;
    frames_at_run = frames;
    write_schedule(start_tick);

    // each enable clear advances the generation; no start follows, so no dump is served
    restart_watch = 1;
    for (int clear = 1; clear <= clears; clear++) begin
      for (int enable = 0; enable < 2; enable++) begin
        reg_write(window(channel) + `MW_CH_CTRL, 32'(enable));
        wait_clocks(4);
        reg_read(window(channel) + `MW_CH_STATUS, status);
        reg_read(window(channel) + `MW_CH_CN0, cn0);
        expect_that(status[3:0] == 0 && status[7:4] == generation + 4'(clear) && cn0 == 0,
                    $sformatf("clear %0d, enable %0d: CH_STATUS 0x%08h CH_CN0 %0d, expected generation %0d and no loop status",
                              clear, enable, status, cn0, 4'(generation + 4'(clear))));
      end
    end

    // a new signal: another code phase at half the code rate, so that dump 0 comes after epoch 0
    at = ((tick_now() + chain_param("restart_start_lead_ticks")) / CLOCKS_PER_SAMPLE) *
        CLOCKS_PER_SAMPLE;
    chain_init(at, chip, fraction, transmit_epoch, carrier_word, code_word);
    new_code = code_word >> 1;
    chips = real'(boundary(0) + chain_param("restart_dump_after_epoch_us") * TICKS_PER_MS / 1000 - at) /
        CLOCKS_PER_SAMPLE * real'(new_code) / 4294967296.0;
    new_chip = 1023 - int'($ceil(chips));
    distance = (new_chip - chip + 1023) % 1023;
    if (distance < 64 || distance > 1023 - 64) new_chip -= 128;
    if (new_chip < 0 || new_chip > 1022) $fatal(1, "restart chip %0d for %.1f chips to dump 0", new_chip, chips);
    new_tx = (transmit_epoch + 80 * longint'(chip - new_chip)) & MASK48;
    $display("restart at tick %0d: chip %0d code word 0x%08h (signal chip %0d word 0x%08h), epoch 0 at %0d",
             at, new_chip, new_code, chip, code_word, boundary(0));

    // staging set, init record, then one write with START and COMMIT
    t_ref = boundary(0);
    chain_prediction(t_ref, pred_c0, pred_c1, pred_c2);
    reg_write(window(channel) + `MW_CH_PRED_C0_LO, pred_c0[31:0]);
    reg_write(window(channel) + `MW_CH_PRED_C0_HI, pred_c0[63:32]);
    reg_write(window(channel) + `MW_CH_PRED_C1, pred_c1);
    reg_write(window(channel) + `MW_CH_PRED_C2, pred_c2);
    reg_write(window(channel) + `MW_CH_PRED_TREF_LO, t_ref[31:0]);
    reg_write(window(channel) + `MW_CH_PRED_TREF_HI, 32'(t_ref[47:32]));
    reg_write(window(channel) + `MW_CH_INIT_CARR, carrier_word);
    reg_write(window(channel) + `MW_CH_INIT_CODE, new_code);
    reg_write(window(channel) + `MW_CH_INIT_CHIP, new_chip);
    reg_write(window(channel) + `MW_CH_INIT_FRAC, 32'd0);
    reg_write(window(channel) + `MW_CH_INIT_TX_LO, new_tx[31:0]);
    reg_write(window(channel) + `MW_CH_INIT_TX_HI, 32'(new_tx[47:32]));
    reg_write(window(channel) + `MW_CH_INIT_START_LO, at[31:0]);
    reg_write(window(channel) + `MW_CH_INIT_START_HI, 32'(at[47:32]));
    reg_write(window(channel) + `MW_CH_CMD, (32'd1 << `MW_CMD_START) | (32'd1 << `MW_CMD_COMMIT));
    fork
      check_first_update(generation, carrier_word, new_code, stale_status, stale_cn0, clears + 1);
    join_none

    // the generation is back where the channel locked, and the loop status must not show it
    wait_clocks(8);
    reg_read(window(channel) + `MW_CH_STATUS, status);
    reg_read(window(channel) + `MW_CH_CN0, cn0);
    expected = 32'(generation) << `MW_CHS_GEN_LSB;
    expect_that(status == expected && cn0 == 0,
                $sformatf("at the restart: CH_STATUS 0x%08h CH_CN0 %0d, expected 0x%08h and 0", status,
                          cn0, expected));

    // epochs 0 and 1 and the postings between them
    while (epochs_seen < 2) begin
      take_interrupts(irq_status);
      check_faults(irq_status);
      if (irq_status[`MW_IRQ_EPOCH]) begin
        alias_epoch(generation, epochs_seen == 0);
        epochs_seen++;
      end
      if (irq_status[`MW_IRQ_PPS_POSTED]) begin
        handle_posting();
        reg_read64(`MW_REG_BIAS_LO, bias);
        reg_read64(`MW_REG_RATE_LO, rate);
        expect_that(bias == 0 && rate == 0,
                    $sformatf("posting %0d from bias 0x%016h rate 0x%016h with no valid epoch",
                              postings, bias, rate));
      end
    end

    // every posted pulse, and no DAC word without a valid epoch
    while (pulses < postings) @(negedge clk);
    wait_clocks(width_expected + 2);
    reg_read(`MW_REG_PPS_COUNT, value);
    expect_that(postings > 0 && value == 32'(pulses) && pulses == postings,
                $sformatf("PPS_COUNT %0d, %0d pulses seen for %0d postings", value, pulses, postings));
    expect_that(frames == frames_at_run,
                $sformatf("%0d DAC frames after CTRL.RUN with no valid epoch", frames - frames_at_run));
    expect_that(update_checked, "no loop update of the restart was written");
    reg_read(`MW_REG_IRQ_STATUS, irq_status);
    check_faults(irq_status);
    $display("scenario %s: generation %0d locked, %0d enable clears, restart back in generation %0d; %0d postings, %0d pulses",
             scenario_name, generation, clears, generation, postings, pulses);
  endtask

  // EPOCH_COUNT at a tick given against a boundary
  task automatic probe_epoch_count(input int k, input longint lead, input int expected);
    logic [31:0] count;
    longint at;
    at = boundary(k) - lead;
    if (at - tick_now() < 8) begin
      fail($sformatf("EPOCH_COUNT probe at T(%0d) %s %.2f ms already passed", k,
                     lead >= 0 ? "-" : "+", abs_real(real'(lead) / TICKS_PER_MS)));
      return;
    end
    wait_clocks(int'(at - tick_now()));
    reg_read(`MW_REG_EPOCH_COUNT, count);
    $display("EPOCH_COUNT %0d at T(%0d) %s %.2f ms", count, k, lead >= 0 ? "-" : "+",
             abs_real(real'(lead) / TICKS_PER_MS));
    expect_that(count == 32'(expected),
                $sformatf("EPOCH_COUNT %0d at T(%0d) %s %.2f ms, expected %0d", count, k,
                          lead >= 0 ? "-" : "+", abs_real(real'(lead) / TICKS_PER_MS),
                          expected));
  endtask

  // a shorter period written after epoch 0 and copied at edge 1, which fires more than THR + P
  // of the new period before T(1), so T(1) stays and T(2) is one new period after it. A time
  // step armed with the period is taken at the same edge and must not move T(1) either.
  task automatic period_cut();
    logic [31:0] irq_status;
    logic [31:0] value;
    logic [31:0] step_read;
    longint write_at;
    longint period_write_done = -1;
    longint step_write_done = -1;
    longint step_seen_tick = -1;
    longint step_distance;
    int steps_seen = 0;

    // prediction for epoch 0, offset so that the bias lies a quarter period inside the clamp
    pred_offset = longint'(chain_real("cut_prediction_offset_ms") * TICKS_PER_MS * 4294967296.0);
    clamp_allowed = 1;
    first_valid_k = 0;
    commit_k = 0;
    start_tick = (tick_now() + chain_param("cut_start_lead_ms") * TICKS_PER_MS) & MASK48;
    commit_prediction();
    write_schedule(start_tick);
    write_at = boundary(0) + chain_param("cut_write_after_ms") * TICKS_PER_MS;
    $display("period cut: T(0) %0d, PERIOD %0d written at %0d, T(1) %0d, T(2) %0d", boundary(0),
             cut_period_ms, write_at, boundary(1), boundary(2));

    fork
      begin
        wait_clocks(int'(write_at - tick_now()));
        reg_write(`MW_REG_PERIOD, 32'(cut_period_ms));
        period_write_done = write_done_tick;
        if (cut_step_armed) begin
          reg_write(`MW_REG_STEP, 32'(cut_step_ticks));
          reg_write(`MW_REG_STEP_CTRL, 32'd1);
          step_write_done = write_done_tick;
        end
      end
      begin
        probe_epoch_count(1, 814308, 1);
        probe_epoch_count(1, 4092, 1);
        probe_epoch_count(1, -12276, 2);
        probe_epoch_count(2, 4092, 2);
        probe_epoch_count(2, -12276, 3);
      end
    join_none

    // epochs 0 to 2 and pulses 1 to 3
    while (epochs_checked < valid_epochs || postings < valid_epochs) begin
      take_interrupts(irq_status);
      check_faults(irq_status);
      if (cut_step_armed && irq_status[`MW_IRQ_STEP]) begin
        if (steps_seen == 0) step_seen_tick = tick_now();
        steps_seen++;
      end
      if (irq_status[`MW_IRQ_EPOCH]) handle_epoch();
      if (irq_status[`MW_IRQ_PPS_POSTED]) begin
        handle_posting();
        reg_read(`MW_REG_TB_STATUS, value);
        expect_that(value[16] == posted_clamp[postings] && int'(value[9:0]) == pulse_period(postings),
                    $sformatf("posting %0d: TB_STATUS 0x%08h, expected clamp %0d and period %0d ms",
                              postings, value, posted_clamp[postings], pulse_period(postings)));
      end
    end
    wait fork;

    // the write must fall between the start and edge 1 for the plan to hold
    expect_that(period_write_done > boundary(0) && posted_edge.exists(CUT_EDGE) &&
                period_write_done < posted_edge[CUT_EDGE],
                $sformatf("PERIOD write done at %0d, not between T(0) %0d and edge 1", period_write_done,
                          boundary(0)));
    expect_that(posted_edge.exists(CUT_EDGE) &&
                boundary(CUT_EDGE) - posted_edge[CUT_EDGE] >=
                thr_ticks(cut_period_ms) + cut_period_ticks,
                "edge 1 is not THR + P of the new period ahead of T(1)");

    // one step, taken at edge 1, leaving T(1) at least THR of the new period ahead, so that it
    // stays pending, and less than THR + P of the old period ahead, so that it is not moved back
    if (cut_step_armed) begin
      expect_that(step_write_done > period_write_done && posted_edge.exists(CUT_EDGE) &&
                  step_write_done < posted_edge[CUT_EDGE],
                  $sformatf("STEP_CTRL write done at %0d, not between the PERIOD write and edge 1",
                            step_write_done));
      expect_that(steps_seen == 1 && posted_edge.exists(CUT_EDGE) &&
                  step_seen_tick > posted_edge[CUT_EDGE],
                  $sformatf("STEP interrupt seen %0d times, first at %0d, expected once after edge 1",
                            steps_seen, step_seen_tick));
      reg_read(`MW_REG_STEP, step_read);
      reg_read(`MW_REG_STEP_CTRL, value);
      expect_that(step_read == 32'(cut_step_ticks) && value == 0,
                  $sformatf("STEP 0x%08h STEP_CTRL 0x%08h after the step, expected 0x%08h and ARM cleared",
                            step_read, value, 32'(cut_step_ticks)));
      step_distance = posted_edge.exists(CUT_EDGE) ?
          boundary(CUT_EDGE) - posted_edge[CUT_EDGE] - 1 - longint'(cut_step_ticks) : -1;
      $display("time step of %0d ticks at edge 1 leaves T(1) %.4f ms ahead", cut_step_ticks,
               real'(step_distance) / TICKS_PER_MS);
      expect_that(step_distance >= thr_ticks(cut_period_ms) &&
                  step_distance < thr_ticks(period_ms) + period_ticks,
                  $sformatf("T(1) %.4f ms ahead after the step, outside THR of the new period to THR + P of the old",
                            real'(step_distance) / TICKS_PER_MS));
    end
    check_run_end();
    expect_that(pulses_truth == postings,
                $sformatf("%0d pulses checked against truth for %0d postings", pulses_truth, postings));
    $display("scenario %s: %0d valid epochs, bias error max %.3f ns (tolerance %.3f ns), %0d pulses, pulse against the offset rule max %.3f ns, correction against exact max %.4f ps",
             scenario_name, epochs_checked, bias_err_max, bias_tol_ns, pulses, pulse_err_max,
             corr_err_max);
  endtask

  initial begin
    logic [31:0] value;
    logic [31:0] irq_status;

    load_scenario();
    chain_disc_reset();
    bring_up();

    configure();
    if (scenario_name == "gen_alias") begin
      warm_start();
      wait_lock();
      gen_alias();
      finish_test();
    end
    if (period_cut_run) begin
      warm_start();
      wait_lock();
      period_cut();
      finish_test();
    end
    if (cold) begin
      pulse_tracking = 0;
      start_schedule();
      if ($test$plusargs("early")) begin
        early_handover();
        finish_test();
      end
      cold_start();
    end else begin
      warm_start();
      wait_lock();
      start_schedule();
    end

    forever begin
      take_interrupts(irq_status);
      check_faults(irq_status);
      if (irq_status[`MW_IRQ_EPOCH]) begin
        handle_epoch();
        if (!pred_committed) begin
          if (cold) begin
            commit_k = last_epoch_k + 1;
            first_valid_k = commit_k;
            frame_skip = frame_word.size();
          end
          commit_prediction();
        end
      end
      if (irq_status[`MW_IRQ_PPS_POSTED]) handle_posting();
      if (epochs_checked >= valid_epochs && postings >= last_epoch_k + 1) break;
    end
    check_run_end();
    expect_that(pulses_truth >= valid_epochs,
                $sformatf("%0d pulses checked against truth", pulses_truth));

    reg_read(window(channel) + `MW_CH_CN0, value);
    reg_read(window(channel) + `MW_CH_STATUS, irq_status);
    $display("scenario %s: C/N0 %.1f dB-Hz reported (%.1f dB-Hz synthesized), channel status 0x%08h",
             scenario_name, real'(value[15:0]) / 10.0, chain_real("cn0_dbhz"), irq_status);
    $display("scenario %s: lock %.1f ms, %0d valid epochs, bias error mean %.3f ns max %.3f ns rms %.3f ns (tolerance %.3f ns)",
             scenario_name, lock_ms, epochs_checked,
             bias_err_sum / (epochs_checked > 0 ? epochs_checked : 1), bias_err_max,
             $sqrt(bias_err_sum2 / (epochs_checked > 0 ? epochs_checked : 1)), bias_tol_ns);
    $display("scenario %s: %0d postings, %0d pulses, correction against exact max %.4f ps, pulse against truth max %.3f ns (tolerance %.3f ns)",
             scenario_name, postings, pulses, corr_err_max, pulse_err_max, pulse_tol_ns);
    $display("scenario %s: %0d DAC frames, %0d with a nonzero aid, largest clock frequency error %.3g",
             scenario_name, frames, aid_changes, chain_freq_max());
    finish_test();
  end

endmodule
