module tb_multi;

  import "DPI-C" function int multi_load(input string path);
  import "DPI-C" function longint multi_param(input string key);
  import "DPI-C" function real multi_real(input string key);
  import "DPI-C" function longint multi_sat_param(input int sat, input string name);
  import "DPI-C" function real multi_sat_real(input int sat, input string name);
  import "DPI-C" function int multi_sample(input longint tick);
  import "DPI-C" function void multi_dac(input longint tick, input int word);
  import "DPI-C" function real multi_bias(input longint tick);
  import "DPI-C" function real multi_freq_max();
  import "DPI-C" function void multi_fade(input int sat, input longint tick);
  import "DPI-C" function void multi_gap(input int sat, input longint from, input longint to);
  import "DPI-C" function void disc_model_reset(input int center, input int low, input int high,
                                                input int hold_n);
  import "DPI-C" function void disc_model_edge(input int steer, input int kp, input int ki,
                                               input int filter, input int preset_arm,
                                               input longint preset);
  import "DPI-C" function int disc_model_solve(
    input int valid, input longint bias, input int period, input longint toffs, output int word,
    output int flags);
  import "DPI-C" function longint disc_model_integrator();
  import "DPI-C" function longint disc_model_drift();
  import "DPI-C" function int disc_model_sat();
  import "DPI-C" function void multi_init(
    input int sat, input longint tick, output int chip, output int fraction,
    output longint transmit_epoch, output int carrier_word, output int code_word);
  import "DPI-C" function void multi_prediction(
    input int sat, input longint t_ref, output longint c0, output int c1, output int c2);
  import "DPI-C" function real multi_true_residual(
    input int sat, input longint c0, input int c1, input int c2, input longint t_ref, input longint ts);
  import "DPI-C" function void mw_bank_reset();
  import "DPI-C" function void mw_bank_dump(
    input int ch, output longint gen, output longint first, output longint ie, output longint qe,
    output longint ip, output longint qp, output longint il, output longint ql, output longint tx,
    output longint init_carr, output longint init_code);
  import "DPI-C" function int multi_bank_clock(
    input int valid, input int data, input longint tick, input int epoch, input int enable,
    input int start_valid, input int start_ch, input int start_carr, input int start_code,
    input int start_chip, input int start_frac, input longint start_tx, input longint start_tick,
    input int ho_valid, input int ho_ch, input int ho_carr, input int ho_code, input int ho_chip,
    input int ho_frac, input longint ho_tx, input longint ho_tick, input int txc_valid,
    input int txc_ch, input int txc_gen, input int txc_ticks, input int aid_valid,
    input int carr_aid, input int code_aid, input int code_aid_rem, input int wr_valid,
    input int wr_addr, input int wr_data, input int upd_valid, input int upd_ch, input int upd_gen,
    input int upd_carr, input int upd_code, input int ack_valid, input int ack_ch);
  import "DPI-C" function void multi_bank_idle(input longint first_tick, input int count);
  import "DPI-C" function int multi_dump_count(input int ch);
  import "DPI-C" function int mw_bank_lagged(input int ch);
  import "DPI-C" function int mw_bank_latch_valid(input int ch);
  import "DPI-C" function void multi_rates(
    input int sat, input longint tick, output real carrier_word, output real code_word);

`include "mw_defs.vh"
`include "chain_harness.svh"

  localparam int NCH = 12;
  localparam int MAX_SATS = 16;
  localparam int KIND_LATE_WRITE = 1;
  localparam int KIND_SINGLE_MOVE = 2;
  localparam int KIND_SINGLE_REUSE = 3;
  localparam int KIND_OUTAGE = 4;
  localparam int KIND_STEER = 5;
  localparam int KIND_DAC_SAT = 6;
  localparam int KIND_SIGNAL_LOSS = 7;
  localparam int KIND_CN0 = 8;
  localparam int KIND_GAP = 9;
  localparam int KIND_CLOSE = 10;
  localparam int KIND_EARLY = 11;
  localparam int KIND_KP_ROUNDING = 12;
  localparam real SAMPLE_HZ = 16.368e6;
  localparam real WORD_HZ = SAMPLE_HZ / 4294967296.0;
  localparam int EMPTY_WAIT = 8184;
  localparam longint NEVER = 64'h7FFF_FFFF_FFFF_FFFF;
  // scenario
  int kind;
  int sat_count;
  int median_thresh;
  int slew_limit;
  real bias_sigmas;
  real noise_margin;
  real cable_phys_ps;
  int sat_prn[MAX_SATS];
  int sat_channel[MAX_SATS];
  int sat_weight[MAX_SATS];
  real sat_sigma[MAX_SATS];
  real sat_error[MAX_SATS];
  int channel_sat[NCH];
  bit channel_live[NCH];
  int single_ch;

  // predictions committed per channel, with the tick of the commit
  longint pred_c0[NCH];
  int pred_c1[NCH];
  int pred_c2[NCH];
  longint pred_tref[NCH];
  longint commit_tick[NCH];
  bit commit_wanted[NCH];

  // shadow registers and their copies at each edge
  int shadow_period;
  int shadow_cable;
  int shadow_user;
  int shadow_mode;
  int shadow_kp;
  int shadow_ki;
  int act_period[int];
  int act_cable[int];
  int act_user[int];
  longint edge_tick_of[int];
  int edge_mode[int];
  int edge_kp[int];
  int edge_ki[int];
  longint bound[int];
  longint start_tick;

  // results
  int epochs_checked = 0;
  int epochs_after_switch = 0;
  int switch_done = 0;
  int last_epoch_k = 0;
  bit epoch_valid[int];
  real epoch_tol[int];
  int pulses_skipped = 0;
  real bias_err_max = 0.0;
  real bias_err_sum2 = 0.0;
  real pulse_step_max = 0.0;
  real pulse_err_last = 0.0;
  bit pulse_err_seen = 0;
  real lock_ms = 0.0;
  real tol_max = 0.0;

  // continuity state of the exact solution check
  longint kept_resid[NCH];
  bit kept_used[NCH];
  int kept_gen[NCH];
  longint kept_raw = 0;
  bit any_valid = 0;
  longint toffs_expected = 0;
  real toffs_var = 0.0;
  real kept_var = 0.0;
  real kept_truth = 0.0;
  real toffs_drift = 0.0;
  int rejected_seen[NCH];

  // sample outage, automatic holdover and restart
  longint outage_from = NEVER;
  longint outage_to = NEVER;
  longint restart_tick = -1;
  int outage_first = -1;
  int epoch_seen = -1;
  int hold_n;
  int drift_rest;
  int miss_count = 0;
  bit auto_hold = 0;
  bit holdover_mark = 0;
  int hold_entries = 0;
  int hold_entry_epoch = -1;
  bit hold_state[int];
  longint last_valid_bias = 0;
  int steer_valid_epochs = 0;
  int empty_epochs = 0;
  int holdover_irqs = 0;
  int holdover_irq_epoch = -1;
  int cadence_irqs = 0;
  int pulses_outage = 0;
  int hold_words = 0;
  real outage_err_max = 0.0;
  real relock_ms = 0.0;

  // missed samples: a gap in the stream or one sample a clock after a used one
  longint close_tick = NEVER;
  longint missed_tick = NEVER;
  int missed_first = -1;
  bit lag_truth[NCH];
  int lagged_epochs = 0;
  int lagged_seen[NCH];
  longint last_word_before = -1;
  int words_lagged = 0;
  bit rejoin_checked = 0;
  real rejoin_bias_step = 0.0;

  // one sample a clock early while a channel waits for its start; the cadence moves with it
  longint early_tick = NEVER;
  longint early_start_tick = -1;
  int early_ch = -1;

  // gains of the disciplining model and the time-constant switch
  int model_kp;
  int model_ki;
  int gain_switches = 0;
  int gain_switch_epoch = -1;
  longint gain_switch_write = -1;
  int gain_word_before = -1;

  // fixed-point loop model with drift and DAC limits
  bit full_model = 0;
  int dac_min = 0;
  int dac_max = 'hFFFFF;
  int sat_state[int];
  int sat_events = 0;
  int sat_irqs = 0;
  int frozen_epochs = 0;
  int last_word = -1;
  longint model_bias = 0;

  // DAC saturation and recovery
  longint need_in_tick = NEVER;
  int need_in_epoch = -1;
  int sat_first_epoch = -1;
  int exit_epoch = -1;
  int exit_bound_epoch = -1;
  int exit_word = 0;
  int sat_before_in = 0;
  real exit_bias_ns = 0.0;

  // signal loss while steering
  longint loss_from = NEVER;
  longint loss_return = NEVER;
  int loss_first = -1;
  int noise_epochs = 0;
  bit noise_epoch[int];
  real noise_err_max = 0.0;
  int lock_lost_irqs = 0;
  bit resume_checked = 0;
  real resume_bias_step = 0.0;
  int resume_word_step = 0;
  real resume_pulse_step = 0.0;
  real offset_of[int];
  bit posting_hold[int];
  longint drift_at_entry = 0;

  // C/N0 after the first full window
  longint lock_cycle[NCH];
  bit cn0_taken[NCH];
  real cn0_read[NCH];
  int cn0_checked = 0;
  int cn0_relocks = 0;

  // Kp words written on the read-back bias so that the next gain transition rounds on a boundary
  int model_edge = 0;
  int epoch_edge = -1;
  bit epoch_model_valid = 0;
  longint epoch_bias = 0;
  bit rounding_pending = 0;
  bit rounding_landed = 0;
  bit rounding_sign = 0;
  int rounding_word = 0;
  int rounding_edge = -1;
  longint rounding_bias = 0;
  longint rounding_write = -1;
  int rounding_positive = 0;
  int rounding_negative = 0;
  int rounding_alone = 0;
  int rounding_skipped = 0;
  int rounding_return_epoch = -1;

  // samples on ticks that are multiples of five, one clock earlier from the early sample on
  function automatic bit on_cadence(input longint tick);
    longint lead = tick >= early_tick ? 1 : 0;
    return (tick + lead) % CLOCKS_PER_SAMPLE == 0;
  endfunction

  // samples from the signal and oscillator model
  always @(negedge clk) begin
    longint next_tick;
    bit silent;
    if (ticking) begin
      next_tick = cycle + 1 + tick_offset;
      silent = next_tick >= outage_from && next_tick < outage_to;
      if ((on_cadence(next_tick) && !silent) || next_tick == close_tick) begin
        sample_valid = 1;
        sample_data  = multi_sample(next_tick)[1:0];
      end else begin
        sample_valid = 0;
      end
    end
  end

  // shadow registers that a write reaches from the next clock
  always @(posedge clk) begin
    if (rst_n && psel && penable && pready && pwrite) begin
      case (paddr)
        `MW_REG_PERIOD: shadow_period = int'(pwdata);
        `MW_REG_CABLE_PS: shadow_cable = int'(pwdata);
        `MW_REG_USER_PS: shadow_user = int'(pwdata);
        `MW_REG_MODE: shadow_mode = int'(pwdata);
        `MW_REG_KP: shadow_kp = int'(pwdata);
        `MW_REG_KI: shadow_ki = int'(pwdata);
        default: ;
      endcase
    end
  end

  // bank model: every clock, the inputs the tracking bank sees; every dump the loop engine takes
  int dumps_compared[NCH];
  int dump_errors = 0;
  int idle_count = 0;
  longint idle_tick;
  logic [NCH-1:0] enable_seen = 0;
  always @(negedge clk) begin
    longint value[11];
    int ch;
    #1;
    // clocks without a sample or a strobe go to the model in one call with the next busy clock
    if (rst_n && !u_dut.u_track_bank.smp_valid && !u_dut.u_track_bank.epoch_stb &&
        !u_dut.u_track_bank.s_start_valid && !u_dut.u_track_bank.s_ho_valid &&
        !u_dut.u_track_bank.s_txc_valid && !u_dut.u_track_bank.aid_valid &&
        !u_dut.u_track_bank.s_code_wr && !u_dut.u_track_bank.s_upd_valid &&
        !u_dut.u_track_bank.s_dump_ack && u_dut.u_track_bank.ch_enable == enable_seen) begin
      if (idle_count == 0) idle_tick = longint'(u_dut.u_track_bank.tick);
      idle_count++;
    end else if (rst_n) begin
      if (idle_count > 0) begin
        if (longint'(u_dut.u_track_bank.tick) != idle_tick + idle_count)
          fail($sformatf("tick %0d after %0d idle clocks from %0d", u_dut.u_track_bank.tick,
                         idle_count, idle_tick));
        multi_bank_idle(idle_tick, idle_count);
      end
      idle_count = 0;
      enable_seen = u_dut.u_track_bank.ch_enable;
      if (u_dut.u_track_bank.s_dump_ack) begin
        ch = int'(u_dut.u_track_bank.s_dump_sel);
        mw_bank_dump(ch, value[0], value[1], value[2], value[3], value[4], value[5], value[6],
                     value[7], value[8], value[9], value[10]);
        checks++;
        if (value[0] != longint'(u_dut.u_track_bank.s_dump_gen) ||
            value[1] != longint'(u_dut.u_track_bank.s_dump_first) ||
            value[2] != longint'(u_dut.u_track_bank.s_dump_ie) ||
            value[3] != longint'(u_dut.u_track_bank.s_dump_qe) ||
            value[4] != longint'(u_dut.u_track_bank.s_dump_ip) ||
            value[5] != longint'(u_dut.u_track_bank.s_dump_qp) ||
            value[6] != longint'(u_dut.u_track_bank.s_dump_il) ||
            value[7] != longint'(u_dut.u_track_bank.s_dump_ql) ||
            value[8] != longint'(u_dut.u_track_bank.s_dump_tx_tick) ||
            value[9] != longint'(u_dut.u_track_bank.s_dump_init_carr) ||
            value[10] != longint'(u_dut.u_track_bank.s_dump_init_code)) begin
          dump_errors++;
          fail($sformatf(
               "channel %0d dump %0d: gen %0d first %0d sums %0h %0h %0h %0h %0h %0h tx %0d init %08h %08h, model gen %0d first %0d sums %0h %0h %0h %0h %0h %0h tx %0d init %08h %08h",
               ch, dumps_compared[ch], u_dut.u_track_bank.s_dump_gen,
               u_dut.u_track_bank.s_dump_first, u_dut.u_track_bank.s_dump_ie,
               u_dut.u_track_bank.s_dump_qe, u_dut.u_track_bank.s_dump_ip,
               u_dut.u_track_bank.s_dump_qp, u_dut.u_track_bank.s_dump_il,
               u_dut.u_track_bank.s_dump_ql, u_dut.u_track_bank.s_dump_tx_tick,
               u_dut.u_track_bank.s_dump_init_carr, u_dut.u_track_bank.s_dump_init_code,
               value[0], value[1], value[2], value[3], value[4], value[5], value[6], value[7],
               value[8], value[9], value[10]));
        end
        dumps_compared[ch]++;
      end
      void'(multi_bank_clock(
          int'(u_dut.u_track_bank.smp_valid), int'(u_dut.u_track_bank.smp_data),
          longint'(u_dut.u_track_bank.tick), int'(u_dut.u_track_bank.epoch_stb),
          int'(u_dut.u_track_bank.ch_enable), int'(u_dut.u_track_bank.s_start_valid),
          int'(u_dut.u_track_bank.s_start_ch), int'(u_dut.u_track_bank.s_start_carr),
          int'(u_dut.u_track_bank.s_start_code), int'(u_dut.u_track_bank.s_start_chip),
          int'(u_dut.u_track_bank.s_start_frac), longint'(u_dut.u_track_bank.s_start_tx_tick),
          longint'(u_dut.u_track_bank.s_start_tick), int'(u_dut.u_track_bank.s_ho_valid),
          int'(u_dut.u_track_bank.s_ho_ch), int'(u_dut.u_track_bank.s_ho_carr),
          int'(u_dut.u_track_bank.s_ho_code), int'(u_dut.u_track_bank.s_ho_chip),
          int'(u_dut.u_track_bank.s_ho_frac), longint'(u_dut.u_track_bank.s_ho_tx_tick),
          longint'(u_dut.u_track_bank.s_ho_tick), int'(u_dut.u_track_bank.s_txc_valid),
          int'(u_dut.u_track_bank.s_txc_ch), int'(u_dut.u_track_bank.s_txc_gen),
          int'(u_dut.u_track_bank.s_txc_ticks), int'(u_dut.u_track_bank.aid_valid),
          int'(u_dut.u_track_bank.carr_aid), int'(u_dut.u_track_bank.code_aid),
          int'(u_dut.u_track_bank.code_aid_rem), int'(u_dut.u_track_bank.s_code_wr),
          int'(u_dut.u_track_bank.s_code_addr), int'(u_dut.u_track_bank.s_code_wdata),
          int'(u_dut.u_track_bank.s_upd_valid), int'(u_dut.u_track_bank.s_upd_ch),
          int'(u_dut.u_track_bank.s_upd_gen), int'(u_dut.u_track_bank.s_upd_carr),
          int'(u_dut.u_track_bank.s_upd_code), int'(u_dut.u_track_bank.s_dump_ack),
          int'(u_dut.u_track_bank.s_dump_sel)));
    end
  end

  function automatic longint scenario_param(input string key);
    return multi_param(key);
  endfunction

  task automatic oscillator_dac(input longint tick, input int word);
    multi_dac(tick, word);
  endtask

  // the shadow registers are copied in the clock of every pulse
  task automatic pulse_rise(input int k, input longint at);
    edge_copy(k, at);
  endtask

  task automatic posting_target(input int k, output longint target_boundary,
                                output int target_period, output int target_cable,
                                output int target_user);
    target_boundary = bound[k];
    target_period = act_period[k-1];
    target_cable = act_cable[k-1];
    target_user = act_user[k-1];
  endtask

  // a write that completes in the edge clock reaches the shadow after this copy
  task automatic edge_copy(input int k, input longint at);
    act_period[k] = shadow_period;
    act_cable[k] = shadow_cable;
    act_user[k] = shadow_user;
    edge_mode[k] = shadow_mode;
    edge_kp[k] = shadow_kp;
    edge_ki[k] = shadow_ki;
    edge_tick_of[k] = at;
    bound[k+1] = (bound[k] + longint'(act_period[k]) * TICKS_PER_MS) & MASK48;
  endtask

  // pulse time against the true boundary with the user offset and the cable error of the register
  task automatic check_pulse_truth(input int k);
    real true_time;
    real error_ns;
    real tolerance;
    real expected_ns;
    int last;
    last = k - 1;
    while (last >= 0 && !(epoch_valid.exists(last) && epoch_valid[last])) last--;
    if ((last != k - 1 &&
         !(kind == KIND_OUTAGE || kind == KIND_SIGNAL_LOSS || kind == KIND_GAP || kind == KIND_CLOSE ||
           kind == KIND_EARLY)) ||
        last < 0 ||
        noise_epoch.exists(last)) begin
      pulses_skipped++;
      return;
    end

    // the epoch's bias tolerance, plus the bias rate over a period taken as wrong by up to twice
    // the largest true rate, plus 1 ns for the noise of the filtered rate
    tolerance = epoch_tol[last] + 1.0 +
        2.0 * multi_freq_max() * real'(act_period[k-1]) * TICKS_PER_MS * TICK_NS;

    // after epochs without a measurement the pulse keeps the bias of the last valid epoch, while
    // the clock drifts at most at the largest true rate from that epoch to this boundary
    if (last != k - 1) begin
      tolerance += multi_freq_max() * real'(bound[k] - bound[last]) * TICK_NS;
      pulses_outage++;
    end
    true_time = real'(posted_edge[k]) + real'(posted_corr_ps[k]) / TICK_PS -
        multi_bias(posted_edge[k]);
    expected_ns = (real'(act_user[k-1]) + cable_phys_ps - real'(act_cable[k-1])) / 1000.0;
    error_ns = (true_time - real'(bound[k])) * TICK_NS - expected_ns;
    pulses_truth++;
    if (abs_real(error_ns) > pulse_err_max) pulse_err_max = abs_real(error_ns);
    if (last != k - 1 && abs_real(error_ns) > outage_err_max) outage_err_max = abs_real(error_ns);
    if (pulse_err_seen && abs_real(error_ns - pulse_err_last) > pulse_step_max)
      pulse_step_max = abs_real(error_ns - pulse_err_last);
    pulse_err_last = error_ns;
    pulse_err_seen = 1;
    $display("pulse %0d: edge %0d corr %0d ps, %0d ms period, cable %0d ps, error against truth %.3f ns (tolerance %.3f ns)",
             k, posted_edge[k], posted_corr_ps[k], act_period[k-1], act_cable[k-1], error_ns,
             tolerance);
    checks++;
    if (abs_real(error_ns) > tolerance)
      fail($sformatf("pulse %0d off truth by %.3f ns, tolerance %.3f ns", k, error_ns, tolerance));
  endtask

  task automatic load_scenario();
    if (!$value$plusargs("scenario=%s", scenario_name)) $fatal(1, "no +scenario= given");
    if (!$value$plusargs("out=%s", out_dir)) $fatal(1, "no +out= given");
    if (multi_load($sformatf("%s/multi_%s.txt", out_dir, scenario_name)) != 0)
      $fatal(1, "cannot read %s/multi_%s.txt", out_dir, scenario_name);
    kind = int'(multi_param("kind"));
    sat_count = int'(multi_param("sats"));
    mode = int'(multi_param("mode"));
    period_ms = int'(multi_param("period_ms"));
    cable_ps = int'(multi_param("cable_ps"));
    cable_phys_ps = real'(cable_ps);
    user_ps = int'(multi_param("user_ps"));
    width = int'(multi_param("width"));
    aid_gain = int'(multi_param("aid_gain"));
    aid_ref = int'(multi_param("aid_ref"));
    spi_cmd = int'(multi_param("spi_cfg")) >> 8;
    valid_epochs = int'(multi_param("valid_epochs"));
    median_thresh = int'(multi_param("median_thresh"));
    slew_limit = int'(multi_param("slew_limit"));
    bias_sigmas = multi_real("bias_sigmas");
    noise_margin = multi_real("noise_margin");
    watchdog = multi_param("watchdog_clocks");
    if ($value$plusargs("valid_epochs=%d", valid_epochs))
      watchdog += longint'(valid_epochs) * period_ms * TICKS_PER_MS;
    width_expected = width == 0 ? 1 : width;
    hold_n = int'(multi_param("hold_n"));
    drift_rest = 1 << ((int'(multi_param("filter")) >> 16) & 31);
    full_model = kind == KIND_DAC_SAT || kind == KIND_SIGNAL_LOSS || kind == KIND_CN0 ||
        kind == KIND_GAP || kind == KIND_CLOSE || kind == KIND_EARLY || kind == KIND_KP_ROUNDING;
    own_loop_model = full_model;
    dac_min = int'(multi_param("dac_min"));
    dac_max = int'(multi_param("dac_max"));
    if (kind == KIND_DAC_SAT) need_in_tick = multi_param("need_in_tick");
    for (int c = 0; c < NCH; c++) begin
      channel_sat[c] = -1;
      channel_live[c] = 0;
      commit_wanted[c] = 0;
      commit_tick[c] = -1;
      kept_used[c] = 0;
      kept_resid[c] = 0;
      kept_gen[c] = 0;
      dumps_compared[c] = 0;
      rejected_seen[c] = 0;
      lock_cycle[c] = -1;
      cn0_taken[c] = 0;
      lag_truth[c] = 0;
      lagged_seen[c] = 0;
    end
    for (int s = 0; s < sat_count; s++) begin
      sat_prn[s] = int'(multi_sat_param(s, "prn"));
      sat_channel[s] = int'(multi_sat_param(s, "channel"));
      sat_weight[s] = int'(multi_sat_param(s, "weight"));
      sat_sigma[s] = multi_sat_real(s, "sigma_ns");
      sat_error[s] = multi_sat_real(s, "pred_error_ticks");
    end
    shadow_mode = mode;
    model_kp = int'(multi_param("kp"));
    model_ki = int'(multi_param("ki"));
    shadow_kp = model_kp;
    shadow_ki = model_ki;
    if (kind == KIND_SINGLE_MOVE || kind == KIND_SINGLE_REUSE) begin
      single_ch = sat_channel[int'(multi_param("single_from"))];
      shadow_mode = mode | (1 << 4) | (single_ch << 8);
    end
  endtask

  task automatic load_code(input int sat);
    int ch = sat_channel[sat];
    write_code(ch, sat_prn[sat]);
    reg_write(window(ch) + `MW_CH_WEIGHT, 32'(sat_weight[sat]));
  endtask

  task automatic configure();
    configure_loops(32'(shadow_mode));
    reg_write(`MW_REG_HOLD_N, 32'(multi_param("hold_n")));
    if (full_model) begin
      reg_write(`MW_REG_DAC_MIN, 32'(dac_min));
      reg_write(`MW_REG_DAC_MAX, 32'(dac_max));
      if (multi_param("preset") != 0) begin
        reg_write(`MW_REG_PRESET_LO, multi_param("preset") & 32'hFFFF_FFFF);
        reg_write(`MW_REG_PRESET_HI, multi_param("preset") >> 32);
        reg_write(`MW_REG_PRESET_CTRL, 32'd1);
      end
    end
    reg_write(`MW_REG_MEDIAN_THRESH, 32'(median_thresh));
    reg_write(`MW_REG_SLEW_LIMIT, 32'(slew_limit));
    reg_write(`MW_REG_IRQ_ENABLE, (32'd1 << `MW_IRQ_PPS_POSTED) | (32'd1 << `MW_IRQ_EPOCH));
    for (int s = 0; s < sat_count; s++) begin
      if (multi_sat_param(s, "start") != 0) begin
        load_code(s);
        reg_write(window(sat_channel[s]) + `MW_CH_CTRL, 32'd1);
      end
    end
  endtask

  // warm start of a satellite's channel from the truth at a sample tick a little ahead
  task automatic warm_start(input int sat);
    warm_start_at(sat, ((tick_now() + 2000) / CLOCKS_PER_SAMPLE) * CLOCKS_PER_SAMPLE);
  endtask

  task automatic warm_start_at(input int sat, input longint at,
                               input logic [31:0] command = 32'd1 << `MW_CMD_START);
    int chip;
    int fraction;
    longint transmit_epoch;
    int carrier_word;
    int code_word;
    int ch = sat_channel[sat];
    logic [31:0] carr_aid;
    logic [31:0] code_aid;
    multi_init(sat, at, chip, fraction, transmit_epoch, carrier_word, code_word);

    // the init words exclude the aid in force
    reg_read(`MW_REG_CARR_AID, carr_aid);
    reg_read(`MW_REG_CODE_AID, code_aid);
    carrier_word -= int'(carr_aid);
    code_word -= int'(code_aid);
    $display("warm start of PRN %0d on channel %0d at tick %0d: chip %0d fraction 0x%08h tx %0d carrier 0x%08h code 0x%08h",
             sat_prn[sat], ch, at, chip, fraction, transmit_epoch, carrier_word, code_word);
    write_start(ch, at, chip, fraction, transmit_epoch, carrier_word, code_word, command);
    channel_sat[ch] = sat;
  endtask

  // warm start and prediction from the true range, taken by one CH_CMD write with START and COMMIT
  task automatic start_committed(input int sat, input longint at, input longint t_ref);
    int ch = sat_channel[sat];
    predict(sat, ch, t_ref);
    write_prediction_set(ch, pred_c0[ch], pred_c1[ch], pred_c2[ch], t_ref);
    warm_start_at(sat, at, (32'd1 << `MW_CMD_START) | (32'd1 << `MW_CMD_COMMIT));
    commit_tick[ch] = write_done_tick;
    channel_live[ch] = 1;
    expect_that(at - write_done_tick >= 64,
                $sformatf("channel %0d: start written at tick %0d, start tick %0d", ch,
                          write_done_tick, at));
  endtask

  // every listed channel in phase lock, then the settling time of the code loop
  task automatic wait_lock(input bit [NCH-1:0] channels, input longint started,
                           input longint settle_ms);
    logic [31:0] status;
    bit [NCH-1:0] locked = 0;
    longint limit = multi_param("lock_timeout_ms") * TICKS_PER_MS;
    while (locked != channels) begin
      wait_clocks(TICKS_PER_MS / 10);
      for (int c = 0; c < NCH; c++) begin
        if (channels[c] && !locked[c]) begin
          reg_read(window(c) + `MW_CH_STATUS, status);
          if (status[1]) begin
            locked[c] = 1;
            lock_cycle[c] = cycle;
            expect_that(status[0], $sformatf("channel %0d not running at lock", c));
            $display("channel %0d: phase lock after %.1f ms, status 0x%08h", c,
                     real'(cycle - started) / TICKS_PER_MS, status);
          end
        end
      end
      // the run goes on without the channels that did not lock, so the other checks still report
      if (cycle - started > limit) begin
        expect_that(0, $sformatf("channels 0x%03h of 0x%03h locked within %0d ms", locked,
                                 channels, multi_param("lock_timeout_ms")));
        break;
      end
    end
    lock_ms = real'(cycle - started) / TICKS_PER_MS;
    while (cycle - started < settle_ms * TICKS_PER_MS) wait_clocks(1000);
  endtask

  task automatic start_schedule();
    start_schedule_at((tick_now() + 2 * TICKS_PER_MS) & MASK48);
  endtask

  task automatic start_schedule_at(input longint at);
    start_tick = at;
    bound[0] = start_tick;
    write_schedule(start_tick);
    edge_copy(0, write_done_tick);

    // the run write copies the shadow registers as an edge
    if (full_model) begin
      disc_model_reset('h80000, dac_min, dac_max, hold_n);
      disc_model_edge(shadow_mode & 3, int'(multi_param("kp")), int'(multi_param("ki")),
                      int'(multi_param("filter")), int'(multi_param("preset") != 0),
                      multi_param("preset"));
    end
  endtask

  // prediction of a channel's satellite, with its deliberate range error, committed at an epoch
  // prediction of a satellite's range for its channel, with the scenario's range error
  task automatic predict(input int sat, input int ch, input longint t_ref);
    multi_prediction(sat, t_ref, pred_c0[ch], pred_c1[ch], pred_c2[ch]);
    pred_c0[ch] += longint'(sat_error[sat] * 4294967296.0);
    pred_tref[ch] = t_ref;
  endtask

  task automatic commit_prediction(input int ch, input longint t_ref);
    int sat = channel_sat[ch];
    predict(sat, ch, t_ref);
    write_prediction(ch, pred_c0[ch], pred_c1[ch], pred_c2[ch], t_ref);
    commit_tick[ch] = write_done_tick;
    channel_live[ch] = 1;
    $display("channel %0d: prediction of PRN %0d committed at tick %0d, range error %.3f ticks",
             ch, sat_prn[sat], commit_tick[ch], sat_error[sat]);
  endtask

  function automatic longint mean_of(input bit [NCH-1:0] members, input int weights[NCH],
                                     input longint values[NCH]);
    logic signed [127:0] total = 0;
    logic signed [127:0] weight = 0;
    logic signed [127:0] magnitude;
    logic signed [127:0] quotient;
    logic signed [127:0] remainder;
    for (int c = 0; c < NCH; c++) begin
      if (members[c]) begin
        total += 128'(signed'(weights[c])) * 128'(values[c]);
        weight += 128'(signed'(weights[c]));
      end
    end
    if (weight == 0) return 0;
    magnitude = total < 0 ? -total : total;
    quotient = magnitude / weight;
    remainder = magnitude - quotient * weight;
    if (2 * remainder >= weight) quotient += 1;
    return longint'(total < 0 ? -quotient : quotient);
  endfunction

  // variance of the weighted mean of the residual noise of a set, ns squared
  function automatic real mean_var(input bit [NCH-1:0] members, input int weights[NCH]);
    real sum2 = 0.0;
    real sum = 0.0;
    for (int c = 0; c < NCH; c++) begin
      if (members[c] && channel_sat[c] >= 0) begin
        sum2 += real'(weights[c]) * real'(weights[c]) * sat_sigma[channel_sat[c]] *
            sat_sigma[channel_sat[c]];
        sum += real'(weights[c]);
      end
    end
    return sum > 0 ? sum2 / (sum * sum) : 0.0;
  endfunction

  // first sample at or after a tick, skipping the outage
  function automatic longint first_sample(input longint from);
    longint lead = from >= early_tick ? 1 : 0;
    longint at = ((from + lead + CLOCKS_PER_SAMPLE - 1) / CLOCKS_PER_SAMPLE) * CLOCKS_PER_SAMPLE -
        lead;
    if (from < early_tick && at >= early_tick) at = early_tick;
    if (at >= outage_from && at < outage_to) at = outage_to;
    return at;
  endfunction

  // tick of the epoch strobe: the first sample at or after the boundary, or the no-sample clock
  function automatic longint epoch_tick(input int k);
    longint at = first_sample(bound[k]);
    return at > bound[k] + EMPTY_WAIT ? bound[k] + EMPTY_WAIT : at;
  endfunction

  // one strobe per boundary, counted, and the no-sample flag of the last strobe
  task automatic outage_epoch_checks(input int k);
    logic [31:0] epoch_count;
    logic [31:0] tb_status;
    bit empty;
    reg_read(`MW_REG_EPOCH_COUNT, epoch_count);
    reg_read(`MW_REG_TB_STATUS, tb_status);
    empty = first_sample(bound[k]) > bound[k] + EMPTY_WAIT;
    if (empty) empty_epochs++;
    expect_that(k == epoch_seen + 1, $sformatf("epoch %0d solved after epoch %0d", k, epoch_seen));
    epoch_seen = k;
    expect_that(epoch_count == 32'(k + 1),
                $sformatf("epoch %0d: EPOCH_COUNT %0d, expected %0d", k, epoch_count, k + 1));
    expect_that(tb_status[17] == empty,
                $sformatf("epoch %0d: TB_STATUS 0x%08h, no-sample epoch %0d", k, tb_status, empty));
  endtask

  // miss count and automatic holdover of the disciplining loop in steering
  task automatic track_holdover(input int k, input bit valid, output bit resumed);
    resumed = 0;
    if (mode != 0) begin
      miss_count = 0;
      auto_hold = 0;
    end else if (valid) begin
      resumed = auto_hold;
      miss_count = 0;
      auto_hold = 0;
    end else begin
      miss_count++;
      if (hold_n != 0 && miss_count >= hold_n && !auto_hold) begin
        auto_hold = 1;
        holdover_mark = 1;
        hold_entries++;
        hold_entry_epoch = k;

        // the steering model has no drift, which is learned only after the first rest
        if (!full_model && steer_valid_epochs > drift_rest)
          $fatal(1, "holdover after %0d valid epochs, past the drift rest of %0d", steer_valid_epochs,
                 drift_rest);
      end
    end
    hold_state[k] = auto_hold;
  endtask

  // one solved epoch: residuals, median test, used set, bias and transition offset by the rules of
  // the time solution, and the bias against the truth of the scenario
  task automatic handle_epoch();
    logic [31:0] count;
    logic [31:0] status;
    logic [31:0] value;
    longint sol_tick;
    longint bias;
    longint raw_bias;
    longint toffs;
    longint resid[NCH];
    logic [31:0] resid_status[NCH];
    int gen[NCH];
    int weights[NCH];
    bit [NCH-1:0] measured;
    bit [NCH-1:0] measured_expected;
    bit [NCH-1:0] locked_now;
    bit [NCH-1:0] eligible;
    bit [NCH-1:0] rejected;
    bit [NCH-1:0] used;
    bit [NCH-1:0] common;
    bit [NCH-1:0] old_set;
    bit [NCH-1:0] used_truth;
    longint ranked[$];
    longint median;
    longint raw;
    longint step;
    longint limit;
    logic signed [127:0] sum;
    longint truth_values[NCH];
    longint expected_tick;
    int n;
    int k;
    int single;
    int single_channel;
    int edge_index;
    real truth;
    real error_ns;
    real tolerance;
    real variance;
    bit resumed;
    bit model_valid;
    bit any_lagged;

    reg_read(`MW_REG_SOL_COUNT, count);
    k = int'(count) - 1;
    if (kind == KIND_OUTAGE) outage_epoch_checks(k);
    last_epoch_k = k;
    reg_read(`MW_REG_SOL_STATUS, status);
    reg_read64(`MW_REG_SOL_TICK_LO, sol_tick);
    reg_read64(`MW_REG_BIAS_LO, bias);
    reg_read64(`MW_REG_RAW_BIAS_LO, raw_bias);
    reg_read64(`MW_REG_TOFFS_LO, toffs);
    for (int c = 0; c < NCH; c++) begin
      reg_read64(window(c) + `MW_CH_RESID_LO, resid[c]);
      reg_read(window(c) + `MW_CH_RESID_STATUS, resid_status[c]);
      reg_read(window(c) + `MW_CH_STATUS, value);
      gen[c] = int'(value[7:4]);
      locked_now[c] = value[1];
      measured[c] = resid_status[c][1];
      if (kind == KIND_CN0) cn0_track(c, value[1]);
      weights[c] = channel_sat[c] >= 0 ? sat_weight[channel_sat[c]] : 1;

      // a channel that missed a sample is never measured; its latch is not valid in the bank model
      expect_that(value[`MW_CHS_LAGGED] == lag_truth[c] && mw_bank_lagged(c) == int'(lag_truth[c]),
                  $sformatf("epoch %0d channel %0d: CH_STATUS 0x%08h, bank model lagged %0d, expected lagged %0d",
                            k, c, value, mw_bank_lagged(c), lag_truth[c]));
      if (value[`MW_CHS_LAGGED]) lagged_seen[c]++;
      measured_expected[c] = channel_live[c] && commit_tick[c] >= 0 && commit_tick[c] < sol_tick &&
          locked_now[c] && first_sample(bound[k]) <= bound[k] + EMPTY_WAIT && !lag_truth[c] &&
          mw_bank_latch_valid(c) != 0;
    end
    any_lagged = 0;
    for (int c = 0; c < NCH; c++) if (lag_truth[c]) any_lagged = 1;
    if (any_lagged) lagged_epochs++;
    expected_tick = epoch_tick(k);
    expect_that(sol_tick == expected_tick,
                $sformatf("epoch %0d tick %0d, expected %0d", k, sol_tick, expected_tick));
    if (kind == KIND_STEER)
      for (int c = 0; c < NCH; c++)
        if (channel_sat[c] >= 0)
          expect_that(locked_now[c], $sformatf("epoch %0d: channel %0d lost phase lock", k, c));
    expect_that(measured == measured_expected,
                $sformatf("epoch %0d measured channels 0x%03h, expected 0x%03h", k, measured,
                          measured_expected));

    // single-satellite copy of the last edge before the solve
    edge_index = -1;
    foreach (edge_tick_of[index]) if (edge_tick_of[index] <= sol_tick) edge_index = index;
    single = edge_index >= 0 ? (edge_mode[edge_index] >> 4) & 1 : 0;
    if ((kind == KIND_STEER || kind == KIND_KP_ROUNDING) && edge_tick_of.exists(edge_index + 1))
      $fatal(1, "epoch %0d: the edge at tick %0d falls between the strobe at %0d and the solve",
             k, edge_tick_of[edge_index+1], sol_tick);
    if (kind == KIND_KP_ROUNDING) apply_gain_edges(k, edge_index);
    epoch_edge = edge_index;
    epoch_bias = bias;
    single_channel = edge_index >= 0 ? (edge_mode[edge_index] >> 8) & 15 : 0;
    for (int c = 0; c < NCH; c++)
      eligible[c] = measured[c] && weights[c] != 0 && (!single || c == single_channel);

    // median test
    rejected = 0;
    n = 0;
    ranked.delete();
    for (int c = 0; c < NCH; c++) if (eligible[c]) ranked.push_back(resid[c]);
    n = ranked.size();
    if (n >= 3 && median_thresh != 0) begin
      ranked.sort();
      if (n % 2 == 1) median = ranked[n/2];
      else begin
        sum = 128'(ranked[n/2-1]) + 128'(ranked[n/2]);
        median = longint'(sum >= 0 ? (sum + 1) >>> 1 : -((-sum + 1) >>> 1));
      end
      for (int c = 0; c < NCH; c++) begin
        sum = 128'(resid[c]) - 128'(median);
        if (sum < 0) sum = -sum;
        if (eligible[c] && sum > (128'(median_thresh) << 16)) rejected[c] = 1;
      end
    end
    used = eligible & ~rejected;
    for (int c = 0; c < NCH; c++) begin
      expect_that(resid_status[c][0] == used[c] && resid_status[c][2] == rejected[c],
                  $sformatf("epoch %0d channel %0d RESID_STATUS 0x%0h, expected used %0d rejected %0d",
                            k, c, resid_status[c], used[c], rejected[c]));
      if (rejected[c]) rejected_seen[c]++;
    end
    expect_that(status[24] == (used != 0) && status[11:0] == used &&
                int'(status[19:16]) == $countones(used),
                $sformatf("epoch %0d SOL_STATUS 0x%08h, expected used 0x%03h", k, status, used));

    // the scenario's truth: every satellite with a range error rejected, every other one used
    used_truth = 0;
    for (int c = 0; c < NCH; c++)
      if (eligible[c] && !(median_thresh != 0 && n >= 3 && sat_error[channel_sat[c]] != 0.0))
        used_truth[c] = 1;
    expect_that(used == used_truth, $sformatf("epoch %0d used set 0x%03h, truth 0x%03h", k, used,
                                              used_truth));
    epoch_valid[k] = used != 0;

    // the loop model counts only channels that should be measured, so a lagged channel that is
    // measured cannot steer the expected DAC words
    model_valid = (used & measured_expected) != 0;
    epoch_model_valid = model_valid && used != 0;
    track_holdover(k, model_valid, resumed);
    if (used == 0) begin
      $display("epoch %0d: tick %0d not valid, measured 0x%03h eligible 0x%03h%s", k, sol_tick,
               measured, eligible, hold_state[k] ? ", holdover" : "");

      if (full_model) model_epoch(k, 0, 0, 0, resumed);
      else if (hold_state[k]) begin

        // holdover before the first drift rest has ended holds the integrator and sends its word
        expected_word.push_back(chain_disc_hold('h80000, 0, 'hFFFFF));
        hold_words++;
        compare_frames();
      end
      return;
    end

    // raw bias, set change and transition offset
    raw = mean_of(used, weights, resid);
    old_set = 0;
    common = 0;
    for (int c = 0; c < NCH; c++) begin
      old_set[c] = kept_used[c];
      common[c] = used[c] && kept_used[c] && kept_gen[c] == gen[c];
    end
    variance = mean_var(used, weights);

    // the first valid epoch after holdover entry is a set change with no common channel
    if (holdover_mark) begin
      common = 0;
      holdover_mark = 0;
    end
    if (common == used && common == old_set) step = 0;
    else if (common != 0) begin
      step = (raw - mean_of(common, weights, resid)) + (mean_of(common, weights, kept_resid) -
                                                         kept_raw);
      toffs_var += variance + 2.0 * mean_var(common, weights) + kept_var;
    end else begin
      step = raw - kept_raw;
      toffs_var += variance + kept_var;
    end
    if (!any_valid) begin
      toffs_expected = 0;
      toffs_var = 0.0;
    end else if (step != 0 || toffs_expected != 0) begin
      sum = 128'(toffs_expected) + 128'(step);
      limit = longint'(slew_limit) << 16;
      if (sum > 128'(limit)) toffs_expected = longint'(sum) - limit;
      else if (sum < -128'(limit)) toffs_expected = longint'(sum) + limit;
      else toffs_expected = 0;
    end
    if (toffs_expected == 0) toffs_var = 0.0;
    expect_that(raw_bias == raw && toffs == toffs_expected && bias == raw - toffs_expected,
                $sformatf("epoch %0d: bias 0x%016h raw 0x%016h offset 0x%016h, expected 0x%016h 0x%016h 0x%016h",
                          k, bias, raw_bias, toffs, raw - toffs_expected, raw, toffs_expected));

    // truth: weighted mean of the true residuals of the used set; a set change also carries the
    // true clock change since the previous valid epoch into the transition offset
    for (int c = 0; c < NCH; c++)
      truth_values[c] = used[c] ? longint'(multi_true_residual(
          channel_sat[c], pred_c0[c], pred_c1[c], pred_c2[c], pred_tref[c], sol_tick) *
                                           4294967296.0) : 0;
    truth = real'(mean_of(used, weights, truth_values)) / 4294967296.0;
    if (step != 0) toffs_drift += abs_real(truth - kept_truth) * TICK_NS;
    if (toffs_expected == 0) toffs_drift = 0.0;
    tolerance = bias_sigmas * noise_margin * $sqrt(variance + toffs_var) + toffs_drift;
    epoch_tol[k] = tolerance;
    error_ns = (real'(bias) / 4294967296.0 - truth) * TICK_NS;
    epochs_checked++;
    if (switch_done) epochs_after_switch++;
    $display("epoch %0d: tick %0d used 0x%03h rejected 0x%03h bias %.4f ticks, true %.4f ticks, offset %.4f ticks, error %.3f ns (tolerance %.3f ns)",
             k, sol_tick, used, rejected, real'(bias) / 4294967296.0, truth,
             real'(toffs) / 4294967296.0, error_ns, tolerance);

    // channels that track noise until their lock detectors give up have no true range
    if (sol_tick >= loss_from && sol_tick < loss_return) begin
      noise_epoch[k] = 1;
      noise_epochs++;
      if (abs_real(error_ns) > noise_err_max) noise_err_max = abs_real(error_ns);
      $display("epoch %0d: measured on channels without a signal, not checked against truth", k);
    end else begin
      if (tolerance > tol_max) tol_max = tolerance;
      bias_err_sum2 += error_ns * error_ns;
      if (abs_real(error_ns) > bias_err_max) bias_err_max = abs_real(error_ns);
      expect_that(abs_real(error_ns) <= tolerance,
                  $sformatf("epoch %0d bias off truth by %.3f ns, tolerance %.3f ns", k, error_ns,
                            tolerance));
    end

    // kept values for the next epoch
    for (int c = 0; c < NCH; c++) begin
      kept_resid[c] = measured[c] ? resid[c] : 0;
      kept_used[c] = used[c];
      kept_gen[c] = gen[c];
    end
    kept_raw = raw;
    kept_var = variance;
    kept_truth = truth;
    any_valid = 1;

    // back in the solution after a restart: the bias moves by at most SLEW_LIMIT from the last
    // valid epoch before the missed samples
    if ((kind == KIND_GAP || kind == KIND_CLOSE) && restart_tick >= 0 && !rejoin_checked &&
        model_valid) begin
      rejoin_bias_step = real'(bias - model_bias) / 4294967296.0;
      rejoin_checked = 1;
      expect_that(abs_real(rejoin_bias_step) <= real'(slew_limit) / 65536.0,
                  $sformatf("epoch %0d: bias steps by %.6f ticks on rejoining, SLEW_LIMIT %.6f", k,
                            rejoin_bias_step, real'(slew_limit) / 65536.0));
      $display("epoch %0d: restarted channels back in the solution, bias step %.6f ticks (SLEW_LIMIT %.6f)",
               k, rejoin_bias_step, real'(slew_limit) / 65536.0);
    end

    // DAC word of this epoch from the read-back bias and the reference integrator; gains copied
    // at an edge take effect at the next processing, with the proportional change folded into I
    if (full_model) model_epoch(k, model_valid, bias, toffs, resumed && model_valid);
    else if (mode == 0) begin
      if (resumed) chain_disc_resume(last_valid_bias, model_kp, 'h80000, 0, 'hFFFFF);
      if (edge_index >= 0 && (edge_kp[edge_index] != model_kp || edge_ki[edge_index] != model_ki))
      begin
        if (edge_kp[edge_index] != model_kp)
          chain_disc_switch(last_valid_bias, model_kp, edge_kp[edge_index], 'h80000, 0, 'hFFFFF);
        model_kp = edge_kp[edge_index];
        model_ki = edge_ki[edge_index];
        gain_switches++;
        gain_switch_epoch = k;
        gain_word_before = expected_word.size() > 0 ? expected_word[$] : -1;
        $display("epoch %0d: gains KP 0x%08h KI 0x%08h copied at the edge of tick %0d take effect",
                 k, model_kp, model_ki, edge_tick_of[edge_index]);
      end
      last_valid_bias = bias;
      steer_valid_epochs++;
      expected_word.push_back(chain_disc_step(bias, model_kp, model_ki, 'h80000, 0, 'hFFFFF));
      $display("epoch %0d: DAC word 0x%05h expected, %0d LSB from the previous word", k,
               expected_word[$], expected_word[$] - (expected_word.size() > 1 ?
               expected_word[expected_word.size()-2] : aid_ref));
      compare_frames();
    end
  endtask

  function automatic int gain_mantissa(input int word);
    return int'({{5{word[26]}}, word[26:0]});
  endfunction

  function automatic real gain_value(input int word);
    int mantissa = gain_mantissa(word);
    longint scale = 64'd1 << (int'(word[31:27]) + 8);
    return real'(mantissa) / real'(scale);
  endfunction

  // one processing of the fixed-point loop model on the read-back bias and transition offset
  task automatic model_epoch(input int k, input bit valid, input longint bias, input longint toffs,
                             input bit resumed);
    int word;
    int flags;
    bit sent;
    longint integ_before = disc_model_integrator();
    real kp = gain_value(int'(multi_param("kp")));
    real ki = gain_value(int'(multi_param("ki")));
    real bound_lsb;
    real slew = real'(slew_limit) / 65536.0;
    sent = disc_model_solve(int'(valid), bias, period_ms, toffs, word, flags) != 0;
    sat_state[k] = disc_model_sat();
    expect_that(flags[2] == hold_state[k],
                $sformatf("epoch %0d: model holdover %0d, miss count gives %0d", k, flags[2],
                          hold_state[k]));
    if (flags[1]) drift_at_entry = disc_model_drift();
    if (flags[0]) sat_events++;
    if (sent && flags[0] && disc_model_integrator() == integ_before) frozen_epochs++;

    // the first valid epoch after holdover: bias within SLEW_LIMIT of the last valid bias and the
    // word within Kp SLEW_LIMIT + Ki b of the last holdover word, plus the rounding of three terms
    if (resumed && valid && last_word >= 0) begin
      resume_bias_step = real'(bias - model_bias) / 4294967296.0;
      resume_word_step = word - last_word;
      bound_lsb = abs_real(kp) * slew + abs_real(ki * real'(bias) / 4294967296.0) + 3.0;
      resume_checked = 1;
      expect_that(abs_real(resume_bias_step) <= slew,
                  $sformatf("epoch %0d: bias steps by %.6f ticks on leaving holdover, SLEW_LIMIT %.6f",
                            k, resume_bias_step, slew));
      expect_that(sent && abs_real(real'(resume_word_step)) <= bound_lsb,
                  $sformatf("epoch %0d: DAC word steps by %0d on leaving holdover, bound %.1f", k,
                            resume_word_step, bound_lsb));
      $display("epoch %0d: steering resumes, bias step %.6f ticks (SLEW_LIMIT %.6f), word step %0d (bound %.1f)",
               k, resume_bias_step, slew, resume_word_step, bound_lsb);
    end
    if (valid) model_bias = bias;

    // saturation: once the need is back in range the word leaves DAC_MAX as soon as the
    // proportional term on the held integrator, with that epoch's own increment, allows it
    if (kind == KIND_DAC_SAT && valid) begin
      if (sent && flags[0] && sat_first_epoch < 0) sat_first_epoch = k;
      if (need_in_epoch < 0 && bound[k] >= need_in_tick) need_in_epoch = k;
      if (need_in_epoch < 0 && sent && word == dac_max) sat_before_in++;
      if (need_in_epoch >= 0 && exit_epoch < 0) begin
        if (exit_bound_epoch < 0 &&
            (kp + ki) * real'(bias) / 4294967296.0 + real'(integ_before) / 4294967296.0 <
            real'(dac_max - 'h80000) - 1.0)
          exit_bound_epoch = k;
        if (sent && word < dac_max) begin
          exit_epoch = k;
          exit_word = word;
          exit_bias_ns = real'(bias) / 4294967296.0 * TICK_NS;
          switch_done = 1;
        end
      end
    end
    if (sent) begin
      if (flags[2]) hold_words++;
      last_word = word;
      expected_word.push_back(word);
      compare_frames();
    end
    if (kind == KIND_GAP || kind == KIND_CLOSE || kind == KIND_EARLY) check_word_count(k);
  endtask

  // C/N0 of a channel read once the first window after its latest phase lock has completed
  task automatic cn0_track(input int c, input bit locked);
    logic [31:0] value;
    real truth;
    real sigma;
    real low;
    real high;
    int sat = channel_sat[c];
    if (sat < 0 || cn0_taken[c]) return;
    if (!locked) begin
      if (lock_cycle[c] >= 0) cn0_relocks++;
      lock_cycle[c] = -1;
      return;
    end
    if (lock_cycle[c] < 0) lock_cycle[c] = cycle;
    if (cycle - lock_cycle[c] < multi_param("cn0_wait_ms") * TICKS_PER_MS) return;
    reg_read(window(c) + `MW_CH_CN0, value);
    truth = multi_sat_real(sat, "cn0_dbhz");
    sigma = multi_sat_real(sat, "cn0_sigma_db");
    low = truth + multi_real("cn0_low_db") - 3.0 * sigma;
    high = truth + multi_real("cn0_high_db") + 3.0 * sigma;
    cn0_read[c] = real'(value[15:0]) / 10.0;
    cn0_taken[c] = 1;
    cn0_checked++;
    $display("channel %0d: PRN %0d at %.1f dB-Hz reads %.1f dB-Hz %.1f ms after lock (%.1f to %.1f dB-Hz allowed)",
             c, sat_prn[sat], truth, cn0_read[c], real'(cycle - lock_cycle[c]) / TICKS_PER_MS, low,
             high);
    expect_that(cn0_read[c] >= low && cn0_read[c] <= high,
                $sformatf("channel %0d: C/N0 %.1f dB-Hz for a %.1f dB-Hz signal, allowed %.1f to %.1f",
                          c, cn0_read[c], truth, low, high));
  endtask

  function automatic bit cn0_done();
    if (cycle > multi_param("cn0_deadline_ms") * TICKS_PER_MS) return 1;
    for (int c = 0; c < NCH; c++) if (channel_sat[c] >= 0 && !cn0_taken[c]) return 0;
    return 1;
  endfunction

  // every signal goes while the samples go on; the channels restart once holdover has run
  task automatic loss_step();
    bit [NCH-1:0] channels = 0;
    logic [31:0] status;
    if (loss_first < 0 && epochs_checked >= int'(multi_param("loss_after"))) begin
      loss_from = first_sample(tick_now() + 10);
      loss_first = last_epoch_k + 1;
      for (int s = 0; s < sat_count; s++) multi_gap(s, loss_from, NEVER);
      $display("every signal removed at tick %0d, before epoch %0d", loss_from, loss_first);
    end else if (loss_first >= 0 && restart_tick < 0 && hold_entry_epoch >= 0 &&
                 last_epoch_k >= hold_entry_epoch + int'(multi_param("hold_epochs")) - 1) begin
      restart_tick = next_restart_tick();
      loss_return = restart_tick;
      for (int s = 0; s < sat_count; s++) begin
        multi_gap(s, loss_from, restart_tick);
        if (multi_sat_param(s, "start") != 0) begin
          reg_read(window(sat_channel[s]) + `MW_CH_STATUS, status);
          expect_that(status[0] && !status[1],
                      $sformatf("channel %0d status 0x%08h after the signals went", sat_channel[s],
                                status));
        end
      end
      restart_from_truth(channels);
      $display("signals return at tick %0d, after epoch %0d", restart_tick, last_epoch_k);
      switch_done = 1;
      fork
        restart_lock(channels);
      join_none
    end
  endtask


  // the outage expects one holdover entry and one cadence error where the samples return
  task automatic expected_faults(input logic [31:0] irq_status, output logic [31:0] allowed);
    allowed = 0;
    if (kind == KIND_OUTAGE) begin
      allowed = (32'd1 << `MW_IRQ_HOLDOVER) | (32'd1 << `MW_IRQ_CADENCE);
      if (irq_status[`MW_IRQ_HOLDOVER]) begin
        holdover_irqs++;
        holdover_irq_epoch = last_epoch_k;
      end
      if (irq_status[`MW_IRQ_CADENCE]) begin
        cadence_irqs++;
        expect_that(outage_to != NEVER && tick_now() > outage_to,
                    $sformatf("CADENCE at tick %0d, samples return at %0d", tick_now(), outage_to));
      end
    end

    // saturation is counted against the model; loss of the signals takes lock and enters holdover
    if (kind == KIND_DAC_SAT) begin
      allowed = 32'd1 << `MW_IRQ_DAC_SAT;
      if (irq_status[`MW_IRQ_DAC_SAT]) sat_irqs++;
    end
    if (kind == KIND_SIGNAL_LOSS) begin
      allowed = (32'd1 << `MW_IRQ_HOLDOVER) | (32'd1 << `MW_IRQ_LOCK_LOST);
      if (irq_status[`MW_IRQ_HOLDOVER]) begin
        holdover_irqs++;
        holdover_irq_epoch = last_epoch_k;
      end
      if (irq_status[`MW_IRQ_LOCK_LOST]) begin
        lock_lost_irqs++;
        expect_that(loss_first >= 0 && last_epoch_k >= loss_first - 1,
                    $sformatf("LOCK_LOST after epoch %0d with the signals present", last_epoch_k));
      end
    end
    if (kind == KIND_CN0) begin
      allowed = 32'd1 << `MW_IRQ_LOCK_LOST;
      if (irq_status[`MW_IRQ_LOCK_LOST]) lock_lost_irqs++;
    end

    // a channel whose code fell behind the signal by the gap may lose lock before its restart
    if (kind == KIND_GAP || kind == KIND_CLOSE) begin
      allowed = (32'd1 << `MW_IRQ_HOLDOVER) | (32'd1 << `MW_IRQ_CADENCE);
      if (kind == KIND_GAP) allowed |= 32'd1 << `MW_IRQ_LOCK_LOST;
      if (irq_status[`MW_IRQ_HOLDOVER]) begin
        holdover_irqs++;
        holdover_irq_epoch = last_epoch_k;
      end
      if (irq_status[`MW_IRQ_LOCK_LOST]) lock_lost_irqs++;
      if (irq_status[`MW_IRQ_CADENCE]) begin
        cadence_irqs++;
        expect_that(missed_tick != NEVER && tick_now() > missed_tick,
                    $sformatf("CADENCE at tick %0d, missed sample at %0d", tick_now(), missed_tick));
      end
    end
    // the fast lock detector may declare a lock during the pull-in and lose it again
    if (kind == KIND_EARLY) begin
      allowed = (32'd1 << `MW_IRQ_CADENCE) | (32'd1 << `MW_IRQ_LOCK_LOST);
      if (irq_status[`MW_IRQ_LOCK_LOST]) lock_lost_irqs++;
      if (irq_status[`MW_IRQ_CADENCE]) begin
        cadence_irqs++;
        expect_that(tick_now() > early_tick,
                    $sformatf("CADENCE at tick %0d, early sample at %0d", tick_now(), early_tick));
      end
    end
  endtask

  // the sample stream stops after a valid epoch, for more than HOLD_N boundaries
  task automatic outage_step();
    bit [NCH-1:0] channels = 0;
    if (outage_first < 0 && epochs_checked >= int'(multi_param("outage_after"))) begin
      outage_from = first_sample(tick_now() + 10);
      outage_first = last_epoch_k + 1;
      switch_done = 1;
      $display("samples stop at tick %0d, before epoch %0d", outage_from, outage_first);
    end else if (outage_first >= 0 && restart_tick < 0 &&
                 last_epoch_k >= outage_first + int'(multi_param("outage_epochs")) - 1) begin

      // The samples return on a slot, and every channel is warm-started from the truth once
      // they are back. A channel waiting across the return would be marked lagged by its first
      // sample, which comes off the slots.
      outage_to = next_restart_tick();
      while (tick_now() <= outage_to) wait_clocks(1);
      restart_tick = next_restart_tick();
      restart_from_truth(channels);
      $display("samples return at tick %0d, after epoch %0d, channels restarted for tick %0d",
               outage_to, last_epoch_k, restart_tick);
      fork
        restart_lock(channels);
      join_none
    end
  endtask

  // samples missed while every channel runs, about 1 ms after the results of an epoch: a gap in
  // the stream, after which the samples resume on the five-clock cadence from the signal as it
  // stands then, or one sample a clock after a used sample. Once the epochs without a
  // measurement have run, every channel is restarted from the truth.
  task automatic missed_step();
    bit [NCH-1:0] channels = 0;
    logic [31:0] status;
    if (missed_first < 0 && epochs_checked >= int'(multi_param("missed_after"))) begin
      if (kind == KIND_GAP) begin
        outage_from = first_sample(tick_now() + TICKS_PER_MS);
        outage_to = outage_from + multi_param("gap_ticks");
        missed_tick = first_sample(outage_to);
        $display("samples stop at tick %0d for %0d ticks, the next at tick %0d, before epoch %0d",
                 outage_from, outage_to - outage_from, missed_tick, last_epoch_k + 1);
      end else begin
        close_tick = first_sample(tick_now() + TICKS_PER_MS) + 1;
        missed_tick = close_tick;
        $display("one sample at tick %0d, a clock after the sample at tick %0d, before epoch %0d",
                 close_tick, close_tick - 1, last_epoch_k + 1);
      end
      missed_first = last_epoch_k + 1;
      last_word_before = frame_word.size() > 0 ? frame_word[$] : -1;
      switch_done = 1;
      for (int c = 0; c < NCH; c++) begin
        if (channel_sat[c] < 0) continue;
        reg_read(window(c) + `MW_CH_STATUS, status);
        expect_that(status[0] && !status[`MW_CHS_LAGGED],
                    $sformatf("channel %0d status 0x%08h before the missed sample", c, status));
      end
      fork
        begin
          while (tick_now() <= missed_tick) wait_clocks(1);
          for (int c = 0; c < NCH; c++) if (channel_sat[c] >= 0) lag_truth[c] = 1;
        end
      join_none
    end else if (missed_first >= 0 && restart_tick < 0 &&
                 last_epoch_k >= missed_first + int'(multi_param("restart_epochs")) - 1) begin
      restart_tick = next_restart_tick();
      restart_from_truth(channels);

      // the flag clears with the start, before the start tick
      wait_clocks(8);
      for (int c = 0; c < NCH; c++) begin
        if (!channels[c]) continue;
        lag_truth[c] = 0;
        reg_read(window(c) + `MW_CH_STATUS, status);
        expect_that(!status[`MW_CHS_LAGGED],
                    $sformatf("channel %0d status 0x%08h after its restart", c, status));
      end
      $display("channels restarted from the truth at tick %0d, after epoch %0d", restart_tick,
               last_epoch_k);
      fork
        restart_lock(channels);
      join_none
    end
  endtask

  // the first satellite's channel waits, with no channel running, for a start sample that comes a
  // clock early; the samples go on five clocks apart from it, the other channels start on that
  // cadence, and epoch 0 follows
  task automatic early_start(output bit [NCH-1:0] channels);
    logic [31:0] status;
    longint first_epoch;
    longint at;
    channels = 0;
    early_ch = sat_channel[0];
    early_start_tick = first_sample(tick_now() + 3000);
    first_epoch = (early_start_tick + multi_param("epoch_after_ms") * TICKS_PER_MS) & MASK48;
    for (int c = 0; c < NCH; c++) begin
      reg_read(window(c) + `MW_CH_STATUS, status);
      expect_that(!status[0], $sformatf("channel %0d status 0x%08h before the first start", c,
                                        status));
    end
    early_tick = early_start_tick - 1;
    start_committed(0, early_start_tick, first_epoch);
    channels[early_ch] = 1;
    reg_read(window(early_ch) + `MW_CH_STATUS, status);
    expect_that(tick_now() < early_tick && !status[0] && !status[`MW_CHS_LAGGED],
                $sformatf("channel %0d status 0x%08h at tick %0d, early sample at %0d", early_ch,
                          status, tick_now(), early_tick));
    $display("channel %0d waits for tick %0d; its start sample comes at tick %0d, four clocks after the one before it",
             early_ch, early_start_tick, early_tick);

    while (tick_now() <= early_tick) wait_clocks(1);
    lag_truth[early_ch] = 1;
    while (tick_now() < early_start_tick + 2 * CLOCKS_PER_SAMPLE) wait_clocks(1);
    reg_read(window(early_ch) + `MW_CH_STATUS, status);
    expect_that(status[0] && status[`MW_CHS_LAGGED],
                $sformatf("channel %0d status 0x%08h after the early sample", early_ch, status));

    at = first_sample(tick_now() + 3000);
    for (int s = 1; s < sat_count; s++) begin
      if (multi_sat_param(s, "start") == 0) continue;
      start_committed(s, at, first_epoch);
      channels[sat_channel[s]] = 1;
    end
    start_schedule_at(first_epoch);
    $display("channels 0x%03h start at tick %0d, epoch 0 at tick %0d", channels & ~(12'd1 << early_ch),
             at, first_epoch);
  endtask

  task automatic early_report();
    expect_that(cadence_irqs == 1, $sformatf("%0d CADENCE interrupts", cadence_irqs));
    expect_that(hold_entries == 0, $sformatf("%0d holdover entries", hold_entries));
    expect_that(lagged_seen[early_ch] == last_epoch_k + 1,
                $sformatf("channel %0d lagged at %0d of %0d epochs", early_ch, lagged_seen[early_ch],
                          last_epoch_k + 1));
    for (int c = 0; c < NCH; c++)
      if (c != early_ch && channel_sat[c] >= 0)
        expect_that(lagged_seen[c] == 0, $sformatf("channel %0d lagged at %0d epochs", c,
                                                   lagged_seen[c]));
    $display("scenario %s: start sample of channel %0d at tick %0d, a clock before its start tick, channel lagged at %0d of %0d epochs; %0d CADENCE, %0d LOCK_LOST interrupts; pulses within %.3f ns of truth",
             scenario_name, early_ch, early_tick, lagged_seen[early_ch], last_epoch_k + 1,
             cadence_irqs, lock_lost_irqs, pulse_err_max);
  endtask

  // a sample a little ahead, far enough for the start writes
  function automatic longint next_restart_tick();
    return ((tick_now() + 3000) / CLOCKS_PER_SAMPLE) * CLOCKS_PER_SAMPLE;
  endfunction

  // every started satellite's channel warm-started from the truth at restart_tick
  task automatic restart_from_truth(output bit [NCH-1:0] channels);
    channels = 0;
    for (int s = 0; s < sat_count; s++) begin
      if (multi_sat_param(s, "start") != 0) begin
        channel_live[sat_channel[s]] = 0;
        channels[sat_channel[s]] = 1;
        warm_start_at(s, restart_tick);
      end
    end
    expect_that(restart_tick - write_done_tick >= 64,
                $sformatf("last start written at tick %0d, start tick %0d", write_done_tick,
                          restart_tick));
  endtask

  // lock again, then commit the predictions for the new generations
  task automatic restart_lock(input bit [NCH-1:0] channels);
    longint started;
    real kept_lock_ms = lock_ms;
    while (tick_now() < restart_tick + TICKS_PER_MS) wait_clocks(100);
    started = cycle - (tick_now() - restart_tick);
    wait_lock(channels, started, multi_param("relock_settle_ms"));
    relock_ms = lock_ms;
    lock_ms = kept_lock_ms;
    for (int c = 0; c < NCH; c++)
      if (channels[c])
        commit_prediction(c, (bound[last_epoch_k] + 2 * longint'(period_ms) * TICKS_PER_MS) & MASK48);
  endtask

  // a write timed to complete in a given clock, checked by the bus monitor
  task automatic write_at(input longint at, input logic [15:0] address, input logic [31:0] data);
    if (at - tick_now() < 2) $fatal(1, "write for tick %0d too late at %0d", at, tick_now());
    wait_clocks(int'(at - 1 - tick_now()));
    reg_write(address, data);
    expect_that(write_done_tick == at,
                $sformatf("write 0x%04h completed at tick %0d, meant for %0d", address,
                          write_done_tick, at));
  endtask

  // period and cable delay written in the last millisecond before edge k, then a period and cable
  // delay write completing in the clock of edge k + 1
  task automatic late_writes(input int k);
    int new_period = int'(multi_param("late_period_ms"));
    int new_cable = int'(multi_param("late_cable_ps"));
    longint edge_tick = posted_edge[k];
    write_at(edge_tick - TICKS_PER_MS / 2, `MW_REG_PERIOD, 32'(new_period));
    reg_write(`MW_REG_CABLE_PS, 32'(new_cable));
    expect_that(edge_tick - write_done_tick > 0 && edge_tick - write_done_tick < TICKS_PER_MS,
                $sformatf("last write at tick %0d, edge %0d", write_done_tick, edge_tick));
    $display("period %0d ms and cable %0d ps written at tick %0d, %0d ticks before edge %0d",
             new_period, new_cable, write_done_tick, edge_tick - write_done_tick, k);
  endtask

  task automatic edge_writes(input int k);
    longint edge_tick = posted_edge[k];
    write_at(edge_tick, `MW_REG_PERIOD, 32'(multi_param("edge_period_ms")));
    reg_write(`MW_REG_CABLE_PS, 32'(multi_param("edge_cable_ps")));
    $display("period %0d ms written in the clock of edge %0d (tick %0d), cable %0d ps after it",
             multi_param("edge_period_ms"), k, edge_tick, multi_param("edge_cable_ps"));
  endtask

  // the sole satellite sets: its signal fades and its channel stops; another takes over
  task automatic single_switch();
    int from = int'(multi_param("single_from"));
    int to = int'(multi_param("single_to"));
    int old_ch = sat_channel[from];
    int new_ch = sat_channel[to];
    multi_fade(from, tick_now());
    reg_write(window(old_ch) + `MW_CH_CTRL, 32'd0);
    channel_live[old_ch] = 0;
    channel_sat[old_ch] = -1;
    reg_write(`MW_REG_MODE, 32'(mode | (1 << 4) | (new_ch << 8)));
    $display("PRN %0d faded, channel %0d stopped at tick %0d; single-satellite channel %0d (PRN %0d)",
             sat_prn[from], old_ch, tick_now(), new_ch, sat_prn[to]);
    switch_done = 1;
    if (kind == KIND_SINGLE_REUSE) fork
      reuse_channel(to);
    join_none
  endtask

  // the stopped channel takes the new satellite: code, start, lock, then its prediction
  task automatic reuse_channel(input int sat);
    int ch = sat_channel[sat];
    longint started;
    load_code(sat);
    reg_write(window(ch) + `MW_CH_CTRL, 32'd1);
    warm_start(sat);
    started = cycle;
    wait_lock(12'(1) << ch, started, multi_param("settle_ms"));
    commit_prediction(ch, (bound[last_epoch_k] + 2 * longint'(period_ms) * TICKS_PER_MS) & MASK48);
  endtask

  // time constant switched while the first large steer is still being pulled in
  task automatic gain_switch();
    reg_write(`MW_REG_KP, 32'(multi_param("switch_kp")));
    reg_write(`MW_REG_KI, 32'(multi_param("switch_ki")));
    gain_switch_write = write_done_tick;
    switch_done = 1;
    $display("KP 0x%08h and KI 0x%08h written at tick %0d, after epoch %0d",
             multi_param("switch_kp"), multi_param("switch_ki"), gain_switch_write, last_epoch_k);
  endtask

  // steering feed-forward: at every aid change the aid step the bank takes against the step of
  // each tracked signal's true NCO rates across the frame, taken on the next clock so that the
  // oscillator model holds the new word
  int aid_seen = 0;
  longint aid_tick[$];
  bit aid_pending = 0;
  int aid_carr_last = 0;
  real aid_code_last = 0.0;
  int aid_carr_new;
  real aid_code_new;
  real residual_max[NCH];
  real code_residual_max[NCH];
  real residual_bound_min = 1e9;
  real steer_step_max_ppm = 0.0;
  int residual_checks = 0;
  always @(negedge clk) begin
    if (aid_pending) begin
      aid_pending = 0;
      steer_residual(aid_tick[$]);
    end
    if (rst_n && kind == KIND_STEER && u_dut.u_track_bank.aid_valid) begin
      aid_pending = 1;
      aid_tick.push_back(tick_now());
      aid_carr_new = int'(u_dut.u_track_bank.carr_aid);
      aid_code_new = real'(int'(u_dut.u_track_bank.code_aid)) +
          real'(int'(u_dut.u_track_bank.code_aid_rem)) / 1540.0;
    end
  end

  task automatic steer_residual(input longint at);
    int word;
    int step_lsb;
    real carrier_before;
    real carrier_after;
    real code_before;
    real code_after;
    real residual_hz;
    real code_residual_hz;
    real bound_hz;
    aid_seen++;
    if (frame_word.size() < aid_seen) begin
      fail($sformatf("aid change %0d at tick %0d without a DAC frame", aid_seen, at));
      return;
    end
    word = frame_word[aid_seen-1];
    step_lsb = word - (aid_seen > 1 ? frame_word[aid_seen-2] : aid_ref);
    expect_that(frame_tick[aid_seen-1] == at,
                $sformatf("aid change %0d at tick %0d, DAC frame %0d ends at tick %0d", aid_seen, at,
                          aid_seen, frame_tick[aid_seen-1]));

    // rounding of both aid words, a gain rounded to its 16 fractional bits, and the satellite
    // Doppler scaled by the step
    bound_hz = WORD_HZ * (1.0 + abs_real(real'(step_lsb)) / 131072.0) +
        multi_real("doppler_max_hz") * abs_real(multi_real("dac_gain") * real'(step_lsb)) + 1e-6;
    if (bound_hz < residual_bound_min) residual_bound_min = bound_hz;
    if (abs_real(multi_real("dac_gain") * real'(step_lsb)) * 1e6 > steer_step_max_ppm)
      steer_step_max_ppm = abs_real(multi_real("dac_gain") * real'(step_lsb)) * 1e6;
    for (int c = 0; c < NCH; c++) begin
      if (channel_sat[c] < 0) continue;
      multi_rates(channel_sat[c], at, carrier_before, code_before);
      multi_rates(channel_sat[c], at + 1, carrier_after, code_after);
      residual_hz = (carrier_after - carrier_before - real'(aid_carr_new - aid_carr_last)) * WORD_HZ;
      code_residual_hz = (code_after - code_before - (aid_code_new - aid_code_last)) * WORD_HZ;
      if (abs_real(residual_hz) > residual_max[c]) residual_max[c] = abs_real(residual_hz);
      if (abs_real(code_residual_hz) > code_residual_max[c])
        code_residual_max[c] = abs_real(code_residual_hz);
      residual_checks++;
      expect_that(abs_real(residual_hz) <= bound_hz,
                  $sformatf("DAC frame %0d (%0d LSB): channel %0d carrier step left %.6f Hz, bound %.6f Hz",
                            aid_seen, step_lsb, c, residual_hz, bound_hz));
      expect_that(abs_real(code_residual_hz) <= bound_hz / 1540.0,
                  $sformatf("DAC frame %0d (%0d LSB): channel %0d code step left %.3e Hz, bound %.3e Hz",
                            aid_seen, step_lsb, c, code_residual_hz, bound_hz / 1540.0));
    end
    $display("DAC frame %0d at tick %0d: word 0x%05h, step %0d LSB (%.4f ppm), carrier aid %0d, bound %.4f mHz",
             aid_seen, at, word, step_lsb, multi_real("dac_gain") * real'(step_lsb) * 1e6,
             aid_carr_new, bound_hz * 1e3);
    aid_carr_last = aid_carr_new;
    aid_code_last = aid_code_new;
  endtask

  // loop frequency error: each new carrier word plus the aid in force against the true rate
  real loop_error_last[NCH];
  bit loop_error_seen[NCH];
  real loop_error_max[NCH];
  real loop_change_max[NCH];
  always @(negedge clk) begin
    int ch;
    real carrier_true;
    real code_true;
    real error_hz;
    if (rst_n && kind == KIND_STEER && any_valid && u_dut.u_track_bank.s_upd_valid) begin
      ch = int'(u_dut.u_track_bank.s_upd_ch);
      if (channel_sat[ch] >= 0) begin
        multi_rates(channel_sat[ch], tick_now(), carrier_true, code_true);
        error_hz = (real'(32'(u_dut.u_track_bank.s_upd_carr + u_dut.u_track_bank.carr_aid)) -
                    carrier_true) * WORD_HZ;
        if (abs_real(error_hz) > loop_error_max[ch]) loop_error_max[ch] = abs_real(error_hz);
        if (loop_error_seen[ch] && abs_real(error_hz - loop_error_last[ch]) > loop_change_max[ch])
          loop_change_max[ch] = abs_real(error_hz - loop_error_last[ch]);
        loop_error_last[ch] = error_hz;
        loop_error_seen[ch] = 1;
      end
    end
  end

  task automatic steer_report();
    real worst = 0.0;
    real code_worst = 0.0;
    expect_that(aid_seen == frames && frames > 0,
                $sformatf("%0d aid changes for %0d DAC frames", aid_seen, frames));
    expect_that(steer_step_max_ppm >= 0.15,
                $sformatf("largest DAC step %.3f ppm, the scenario wants about 0.2 ppm",
                          steer_step_max_ppm));
    expect_that(gain_switches == 1 && gain_switch_epoch > 1 && gain_word_before >= 0,
                $sformatf("%0d gain switches, at epoch %0d", gain_switches, gain_switch_epoch));
    for (int c = 0; c < NCH; c++) begin
      if (channel_sat[c] < 0) continue;
      if (residual_max[c] > worst) worst = residual_max[c];
      if (code_residual_max[c] > code_worst) code_worst = code_residual_max[c];
      $display("channel %0d: steering residual carrier %.4f mHz code %.2e Hz; loop frequency error max %.2f Hz, largest change between dumps %.2f Hz",
               c, residual_max[c] * 1e3, code_residual_max[c], loop_error_max[c],
               loop_change_max[c]);
    end
    $display("scenario %s: %0d DAC frames, largest step %.4f ppm, gains switched at epoch %0d, steering residual max %.4f mHz carrier, %.2e Hz code (bound at least %.4f mHz), %0d residuals checked",
             scenario_name, frames, steer_step_max_ppm, gain_switch_epoch, worst * 1e3, code_worst,
             residual_bound_min * 1e3, residual_checks);
  endtask

  // no more DAC words than the loop model has sent, the word of this epoch possibly in flight
  task automatic check_word_count(input int k);
    expect_that(frame_word.size() - frame_skip <= expected_word.size() + 1,
                $sformatf("epoch %0d: %0d DAC frames, the loop model has sent %0d words", k,
                          frame_word.size() - frame_skip, expected_word.size()));
  endtask

  task automatic missed_report();
    int first_step = 0;
    for (int i = 0; i < frame_word.size(); i++) begin
      if (frame_tick[i] <= missed_tick || last_word_before < 0) continue;
      if (restart_tick >= 0 && frame_tick[i] > restart_tick) break;
      if (words_lagged == 0) first_step = frame_word[i] - int'(last_word_before);
      words_lagged++;
    end
    expect_that(missed_first >= 0 && restart_tick >= 0 && rejoin_checked,
                $sformatf("missed sample before epoch %0d, restart at tick %0d, rejoined %0d",
                          missed_first, restart_tick, rejoin_checked));
    expect_that(lagged_epochs >= int'(multi_param("restart_epochs")),
                $sformatf("%0d epochs with lagged channels, %0d expected before the restart",
                          lagged_epochs, multi_param("restart_epochs")));
    for (int c = 0; c < NCH; c++)
      if (channel_sat[c] >= 0)
        expect_that(lagged_seen[c] == lagged_epochs,
                    $sformatf("channel %0d lagged at %0d of %0d epochs", c, lagged_seen[c],
                              lagged_epochs));
    expect_that(pulses_outage >= int'(multi_param("restart_epochs")),
                $sformatf("%0d pulses checked after epochs without a measurement", pulses_outage));
    if (kind == KIND_GAP) begin
      expect_that(cadence_irqs == 1, $sformatf("%0d CADENCE interrupts", cadence_irqs));
      expect_that(hold_entries == 1 && hold_entry_epoch == missed_first + hold_n - 1 &&
                  holdover_irqs == 1 && holdover_irq_epoch == hold_entry_epoch,
                  $sformatf("%0d holdover entries at epoch %0d, %0d HOLDOVER interrupts after epoch %0d, gap before epoch %0d",
                            hold_entries, hold_entry_epoch, holdover_irqs, holdover_irq_epoch,
                            missed_first));
      expect_that(resume_checked && !auto_hold, $sformatf("holdover left %0d, holdover at the end %0d",
                                                          resume_checked, auto_hold));
    end else begin
      // the sample a clock after the used one and the next sample four clocks later
      expect_that(cadence_irqs == 1 || cadence_irqs == 2,
                  $sformatf("%0d CADENCE interrupts", cadence_irqs));
      expect_that(hold_entries == 0, $sformatf("%0d holdover entries", hold_entries));
    end
    $display("scenario %s: missed sample at tick %0d, %0d epochs with lagged channels, restart at tick %0d, lock again after %.1f ms, bias step %.6f ticks on rejoining; %0d DAC words from the missed sample to the restart, the first %0d LSB from the last word before it; holdover from epoch %0d with %0d words; %0d LOCK_LOST, %0d CADENCE interrupts; pulses after epochs without a measurement within %.3f ns of truth",
             scenario_name, missed_tick, lagged_epochs, restart_tick, relock_ms, rejoin_bias_step,
             words_lagged, first_step, hold_entry_epoch, hold_words, lock_lost_irqs, cadence_irqs,
             outage_err_max);
  endtask

  // holdover state of the disciplining loop at every posting of the outage
  task automatic check_posting_holdover();
    int k = postings;
    if ((kind == KIND_OUTAGE || kind == KIND_SIGNAL_LOSS || kind == KIND_GAP ||
         kind == KIND_CLOSE || kind == KIND_EARLY) && hold_state.exists(k - 1))
      expect_that(posting_disc_status[0] == hold_state[k-1] &&
                  posting_disc_status[3] == hold_state[k-1] && posting_disc_status[4] == 0 &&
                  posting_status[1] == hold_state[k-1],
                  $sformatf("posting %0d: DISC_STATUS 0x%02h STATUS 0x%08h, holdover %0d expected",
                            k, posting_disc_status, posting_status, hold_state[k-1]));
  endtask

  // integrator, drift and limit flags of the loop model at every posting; leaving holdover moves
  // the target by at most SLEW_LIMIT plus the bias rate over a period
  task automatic check_posting_model();
    int k = postings;
    longint integ;
    longint drift;
    longint rate;
    if (!full_model) return;
    reg_read64(`MW_REG_INTEG_LO, integ);
    reg_read64(`MW_REG_DRIFT_LO, drift);
    reg_read64(`MW_REG_RATE_LO, rate);
    expect_that(integ == disc_model_integrator() && drift == disc_model_drift(),
                $sformatf("posting %0d: integrator 0x%016h drift 0x%016h, expected 0x%016h 0x%016h",
                          k, integ, drift, disc_model_integrator(), disc_model_drift()));
    if (sat_state.exists(k - 1))
      expect_that(posting_disc_status[2:1] == 2'(sat_state[k-1]) &&
                  posting_status[3:2] == 2'(sat_state[k-1]),
                  $sformatf("posting %0d: DISC_STATUS 0x%02h STATUS 0x%08h, limit flags %0d expected",
                            k, posting_disc_status, posting_status, sat_state[k-1]));
    offset_of[k] = real'(posted_edge[k] - bound[k]) + real'(posted_corr_ps[k]) / TICK_PS;
    posting_hold[k] = posting_disc_status[0];
    if (kind == KIND_SIGNAL_LOSS && posting_hold.exists(k - 1) && posting_hold[k-1] &&
        !posting_disc_status[0]) begin
      resume_pulse_step = offset_of[k] - offset_of[k-1];
      expect_that(abs_real(resume_pulse_step) <= real'(slew_limit) / 65536.0 +
                  abs_real(real'(rate)) / 281474976710656.0 * act_period[k-1] + 1e-4,
                  $sformatf("posting %0d: target moves by %.6f ticks on leaving holdover, rate %.6f ticks/ms",
                            k, resume_pulse_step, real'(rate) / 281474976710656.0));
      $display("posting %0d: first after holdover, target moves by %.6f ticks", k,
               resume_pulse_step);
    end
  endtask

  // gmul(g, x) rounds m x at a boundary, where one more in the exact product changes the result
  function automatic bit on_boundary(input int word, input longint value);
    int n = int'(word[31:27]) + 8;
    logic signed [127:0] product = 128'(longint'(gain_mantissa(word))) * 128'(value);
    logic [127:0] magnitude;
    logic [127:0] half = 128'd1 << (n - 1);
    if (product > 0) return (product & ((half << 1) - 1)) == half - 1;
    magnitude = -product;
    return product < 0 && (magnitude & ((half << 1) - 1)) == half;
  endfunction

  // the Kp word nearest the nominal one, with its exponent e and other than the word in force,
  // whose product with b is positive with residue 2^(n-1) - 1 modulo 2^n, or negative with
  // |m b| = 2^(n-1) modulo 2^n, n = e + 8
  function automatic int boundary_word(input int nominal, input int current, input longint b,
                                       input bit positive, output bit found);
    int exponent = int'(nominal[31:27]);
    int n = exponent + 8;
    longint mantissa = longint'(gain_mantissa(nominal));
    longint nominal_magnitude = mantissa < 0 ? -mantissa : mantissa;
    longint b_magnitude = b < 0 ? -b : b;
    longint scale = 64'sd1 << n;
    longint odd;
    longint inverse;
    longint base;
    longint step;
    longint magnitude;
    int zeros = 0;
    int word;
    found = 0;
    if (b == 0 || mantissa == 0 || ((mantissa < 0) == (b < 0)) != positive) return 0;
    while (((b_magnitude >> zeros) & 1) == 0) zeros++;
    odd = b_magnitude >> zeros;

    // a positive boundary is odd, so it needs an odd b and m = (2^(n-1) - 1) / b modulo 2^n
    if (positive) begin
      if (zeros != 0) return 0;
      inverse = odd;
      repeat (6) inverse = inverse * (2 - odd * inverse);
      base = ((scale / 2 - 1) * inverse) & (scale - 1);
      step = scale;
    end else begin
      if (zeros > n - 1) return 0;
      base = 64'sd1 << (n - 1 - zeros);
      step = 64'sd1 << (n - zeros);
    end
    magnitude = base + (nominal_magnitude - base + step / 2) / step * step;
    word = (exponent << 27) | (int'(mantissa < 0 ? -magnitude : magnitude) & 32'h07FF_FFFF);
    if (word == current) begin
      magnitude += magnitude <= nominal_magnitude ? step : -step;
      word = (exponent << 27) | (int'(mantissa < 0 ? -magnitude : magnitude) & 32'h07FF_FFFF);
    end
    if (magnitude <= 0 || magnitude >= 64'sd1 << 26) return 0;
    if (!on_boundary(word, b))
      $fatal(1, "stimulus: KP 0x%08h times bias 0x%016h is not on a rounding boundary", word, b);
    found = 1;
    return word;
  endfunction

  // edges copied since the last processing go to the loop model's waiting set; a Kp word written
  // for a boundary must be the one copied at the first edge after the write
  task automatic apply_gain_edges(input int k, input int edge_index);
    for (int i = model_edge + 1; i <= edge_index; i++)
      disc_model_edge(edge_mode[i] & 3, edge_kp[i], edge_ki[i], int'(multi_param("filter")), 0, 0);
    model_edge = edge_index > model_edge ? edge_index : model_edge;
    if (!rounding_pending) return;
    if (edge_index != rounding_edge + 1 || edge_kp[edge_index] != rounding_word ||
        model_bias != rounding_bias)
      $fatal(1, "stimulus: epoch %0d takes edge %0d with KP 0x%08h and last bias 0x%016h; KP 0x%08h was written at tick %0d for edge %0d and bias 0x%016h",
             k, edge_index, edge_kp[edge_index], model_bias, rounding_word, rounding_write,
             rounding_edge + 1, rounding_bias);
    rounding_pending = 0;
    rounding_landed = 1;
    if (rounding_sign) rounding_positive++;
    else rounding_negative++;
    $display("epoch %0d: gain transition to KP 0x%08h on the last bias 0x%016h, %s product on a rounding boundary",
             k, rounding_word, rounding_bias, rounding_sign ? "positive" : "negative");
  endtask

  // after each processing: the next Kp word on a boundary of the bias just read, and once every
  // transition wanted has been made, the nominal word again
  task automatic rounding_step();
    int nominal = int'(multi_param("kp"));
    int current = edge_kp[epoch_edge];
    int word;
    bit found = 0;
    bit positive = 0;

    // the Ki product of the same processing, on a boundary of its own, would hide the forced one
    if (rounding_landed) begin
      rounding_landed = 0;
      if (!(epoch_model_valid && on_boundary(edge_ki[epoch_edge], epoch_bias))) rounding_alone++;
    end
    if (switch_done || !epoch_model_valid || epochs_checked < int'(multi_param("rounding_from")))
      return;
    if ((rounding_positive >= int'(multi_param("rounding_positive")) &&
         rounding_negative >= int'(multi_param("rounding_negative"))) ||
        epochs_checked >= int'(multi_param("rounding_epochs"))) begin
      reg_write(`MW_REG_KP, 32'(nominal));
      switch_done = 1;
      rounding_return_epoch = last_epoch_k + 1;
      $display("epoch %0d: KP 0x%08h written back at tick %0d", last_epoch_k, nominal,
               write_done_tick);
      return;
    end
    if (rounding_positive < int'(multi_param("rounding_positive"))) begin
      word = boundary_word(nominal, current, epoch_bias, 1, found);
      positive = 1;
    end
    if (!found && rounding_negative < int'(multi_param("rounding_negative"))) begin
      word = boundary_word(nominal, current, epoch_bias, 0, found);
      positive = 0;
    end
    if (!found) return;

    // with the old product on a boundary as well, the two changes cancel in the transition
    if (on_boundary(current, epoch_bias)) begin
      rounding_skipped++;
      $display("epoch %0d: bias 0x%016h on a rounding boundary of KP 0x%08h in force, left out",
               last_epoch_k, epoch_bias, current);
      return;
    end
    reg_write(`MW_REG_KP, 32'(word));
    rounding_pending = 1;
    rounding_sign = positive;
    rounding_word = word;
    rounding_edge = epoch_edge;
    rounding_bias = epoch_bias;
    rounding_write = write_done_tick;
    $display("epoch %0d: bias 0x%016h, KP 0x%08h (%.6f LSB per tick) written at tick %0d for a %s product on a rounding boundary",
             last_epoch_k, epoch_bias, word, gain_value(word), write_done_tick,
             positive ? "positive" : "negative");
  endtask

  task automatic rounding_report();
    expect_that(rounding_positive >= int'(multi_param("rounding_positive")) &&
                rounding_negative >= int'(multi_param("rounding_negative")),
                $sformatf("%0d positive and %0d negative products on a rounding boundary in %0d valid epochs",
                          rounding_positive, rounding_negative, epochs_checked));
    expect_that(switch_done && epochs_after_switch >= int'(multi_param("after_epochs")),
                $sformatf("KP written back at epoch %0d, %0d valid epochs after it",
                          rounding_return_epoch, epochs_after_switch));
    $display("scenario %s: %0d gain transitions with the new product on a rounding boundary, %0d positive and %0d negative, %0d without a Ki product on a boundary in the same processing; %0d epochs left out with the old product on a boundary; KP back to nominal at epoch %0d",
             scenario_name, rounding_positive + rounding_negative, rounding_positive,
             rounding_negative, rounding_alone, rounding_skipped, rounding_return_epoch);
  endtask

  initial begin
    logic [31:0] value;
    logic [31:0] irq_status;
    bit [NCH-1:0] started_channels;
    longint started;
    int late_k;

    load_scenario();
    chain_disc_reset();
    mw_bank_reset();
    bring_up();

    configure();
    started = cycle;
    started_channels = 0;
    if (kind == KIND_EARLY) begin
      early_start(started_channels);
      started = cycle - (tick_now() - early_start_tick);
      fork
        wait_lock(started_channels, started, 0);
      join_none
    end else begin
      for (int s = 0; s < sat_count; s++) begin
        if (multi_sat_param(s, "start") != 0) begin
          warm_start(s);
          started_channels[sat_channel[s]] = 1;
        end
      end
      wait_lock(started_channels, started, multi_param("settle_ms"));
      start_schedule();
    end
    late_k = kind == KIND_LATE_WRITE ? int'(multi_param("late_k")) : -1;

    forever begin
      take_interrupts(irq_status);
      if (irq_status[`MW_IRQ_EPOCH]) begin
        handle_epoch();
        if (kind == KIND_OUTAGE) outage_step();
        if (kind == KIND_SIGNAL_LOSS) loss_step();
        if (kind == KIND_GAP || kind == KIND_CLOSE) missed_step();
        if (last_epoch_k == 0 && kind != KIND_EARLY)
          for (int c = 0; c < NCH; c++)
            if (channel_sat[c] >= 0) commit_prediction(c, bound[1]);
        if ((kind == KIND_SINGLE_MOVE || kind == KIND_SINGLE_REUSE) && !switch_done &&
            epochs_checked >= int'(multi_param("switch_epoch")))
          single_switch();
        if (kind == KIND_STEER && !switch_done &&
            epochs_checked >= int'(multi_param("switch_epoch")))
          gain_switch();
        if (kind == KIND_KP_ROUNDING) rounding_step();
      end
      check_faults(irq_status);
      if (irq_status[`MW_IRQ_PPS_POSTED]) begin
        handle_posting();
        check_posting_holdover();
        check_posting_model();
        if (postings == late_k) late_writes(late_k);
        if (postings == late_k + 1) edge_writes(late_k + 1);
      end
      if (epochs_checked >= valid_epochs && postings >= last_epoch_k + 1 &&
          (!switch_done || epochs_after_switch >= int'(multi_param("after_epochs"))) &&
          (!(kind == KIND_DAC_SAT || kind == KIND_SIGNAL_LOSS || kind == KIND_GAP ||
             kind == KIND_CLOSE || kind == KIND_KP_ROUNDING) || switch_done) &&
          (kind != KIND_CN0 || cn0_done()))
        break;
    end
    check_run_end();
    expect_that(pulses_truth >= valid_epochs - 1,
                $sformatf("%0d pulses checked against truth", pulses_truth));
    for (int c = 0; c < NCH; c++) begin
      if (started_channels[c] || channel_sat[c] >= 0) begin
        expect_that(dumps_compared[c] > 100 && multi_dump_count(c) - dumps_compared[c] <= 1 &&
                    multi_dump_count(c) >= dumps_compared[c],
                    $sformatf("channel %0d: %0d dumps compared, %0d in the model", c,
                              dumps_compared[c], multi_dump_count(c)));
        reg_read(window(c) + `MW_CH_CN0, value);
        $display("channel %0d: PRN %0d, C/N0 %.1f dB-Hz reported, %0d dumps equal to the model, rejected at %0d epochs",
                 c, channel_sat[c] >= 0 ? sat_prn[channel_sat[c]] : 0, real'(value[15:0]) / 10.0,
                 dumps_compared[c], rejected_seen[c]);
      end
    end
    for (int s = 0; s < sat_count; s++)
      if (sat_error[s] != 0.0)
        expect_that(rejected_seen[sat_channel[s]] == epochs_checked,
                    $sformatf("PRN %0d with a range error rejected at %0d of %0d epochs",
                              sat_prn[s], rejected_seen[sat_channel[s]], epochs_checked));

    if (kind == KIND_OUTAGE) begin
      expect_that(empty_epochs == int'(multi_param("outage_epochs")),
                  $sformatf("%0d no-sample epochs, %0d boundaries in the outage", empty_epochs,
                            multi_param("outage_epochs")));
      expect_that(hold_entries == 1 && hold_entry_epoch == outage_first + hold_n - 1,
                  $sformatf("holdover entry at epoch %0d (%0d entries), outage from epoch %0d",
                            hold_entry_epoch, hold_entries, outage_first));
      expect_that(holdover_irqs == 1 && holdover_irq_epoch == hold_entry_epoch,
                  $sformatf("%0d HOLDOVER interrupts, seen after epoch %0d, entry at epoch %0d",
                            holdover_irqs, holdover_irq_epoch, hold_entry_epoch));
      expect_that(cadence_irqs == 1, $sformatf("%0d CADENCE interrupts", cadence_irqs));
      expect_that(pulses_outage >= int'(multi_param("outage_epochs")),
                  $sformatf("%0d pulses checked after epochs without a measurement", pulses_outage));
      expect_that(hold_words > 0 && !auto_hold, $sformatf("%0d holdover words, holdover at the end %0d",
                                                            hold_words, auto_hold));
      $display("scenario %s: samples stopped at tick %0d and returned at %0d, %0d no-sample epochs, holdover from epoch %0d with %0d words, lock again after %.1f ms, pulses after epochs without a measurement within %.3f ns of truth",
               scenario_name, outage_from, outage_to, empty_epochs, hold_entry_epoch, hold_words,
               relock_ms, outage_err_max);
    end
    if (kind == KIND_DAC_SAT) begin
      expect_that(sat_events > 0 && sat_irqs == sat_events,
                  $sformatf("%0d DAC_SAT interrupts for %0d clamped words", sat_irqs, sat_events));
      expect_that(frozen_epochs > 0 && sat_before_in > 0,
                  $sformatf("%0d words at DAC_MAX before the need returned, %0d held the integrator",
                            sat_before_in, frozen_epochs));
      expect_that(exit_epoch >= 0 && (exit_bound_epoch < 0 || exit_epoch <= exit_bound_epoch),
                  $sformatf("word left DAC_MAX at epoch %0d, the held integrator allows it from epoch %0d",
                            exit_epoch, exit_bound_epoch));
      $display("scenario %s: %0d clamped words from epoch %0d (%0d before the need returned), integrator held at %0d, need in range from epoch %0d, word 0x%05h below DAC_MAX at epoch %0d (allowed from %0d) with the bias at %.3f ns, which a wound-up integrator at DAC_MAX would need below zero",
               scenario_name, sat_events, sat_first_epoch, sat_before_in, frozen_epochs,
               need_in_epoch, exit_word, exit_epoch, exit_bound_epoch, exit_bias_ns);
    end
    if (kind == KIND_SIGNAL_LOSS) begin
      expect_that(hold_entries == 1 && holdover_irqs == 1 && holdover_irq_epoch == hold_entry_epoch,
                  $sformatf("%0d holdover entries at epoch %0d, %0d HOLDOVER interrupts after epoch %0d",
                            hold_entries, hold_entry_epoch, holdover_irqs, holdover_irq_epoch));
      expect_that(lock_lost_irqs > 0, "no LOCK_LOST after the signals went");
      expect_that(hold_words >= int'(multi_param("hold_epochs")) && !auto_hold,
                  $sformatf("%0d holdover words, holdover at the end %0d", hold_words, auto_hold));
      expect_that(drift_at_entry != 0, "no drift learned before holdover");
      expect_that(resume_checked, "no valid epoch after holdover");
      $display("scenario %s: signals removed at tick %0d, %0d epochs measured without a signal (bias up to %.3f ns off truth), holdover from epoch %0d with %0d words on a drift of %.6f LSB/ms, lock again after %.1f ms, bias step %.6f ticks, word step %0d, target step %.6f ticks on leaving holdover",
               scenario_name, loss_from, noise_epochs, noise_err_max, hold_entry_epoch, hold_words,
               real'(drift_at_entry) / 281474976710656.0, relock_ms, resume_bias_step,
               resume_word_step, resume_pulse_step);
    end
    if (kind == KIND_CN0) begin
      for (int c = 0; c < NCH; c++)
        if (channel_sat[c] >= 0)
          expect_that(cn0_taken[c], $sformatf("channel %0d: no full C/N0 window after lock", c));
      $display("scenario %s: %0d channels checked for C/N0, %0d lock losses before the window, %0d LOCK_LOST interrupts",
               scenario_name, cn0_checked, cn0_relocks, lock_lost_irqs);
    end
    if (kind == KIND_GAP || kind == KIND_CLOSE) missed_report();
    if (kind == KIND_EARLY) early_report();
    if (kind == KIND_STEER) steer_report();
    if (kind == KIND_KP_ROUNDING) rounding_report();
    $display("scenario %s: lock %.1f ms, %0d valid epochs, bias error max %.3f ns rms %.3f ns (largest tolerance %.3f ns)",
             scenario_name, lock_ms, epochs_checked, bias_err_max,
             $sqrt(bias_err_sum2 / (epochs_checked > 0 ? epochs_checked : 1)), tol_max);
    $display("scenario %s: %0d postings, %0d pulses, %0d against truth (%0d after invalid epochs not), correction against exact max %.4f ps, pulse against truth max %.3f ns, largest change between pulses %.3f ns",
             scenario_name, postings, pulses, pulses_truth, pulses_skipped, corr_err_max,
             pulse_err_max, pulse_step_max);
    $display("scenario %s: %0d DAC frames, %0d with a nonzero aid, %0d dump mismatches",
             scenario_name, frames, aid_changes, dump_errors);
    finish_test();
  end

endmodule
