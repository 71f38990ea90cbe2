`include "mw_defs.vh"

module tb_loop_modes;

  localparam NCH = `MW_NCH;
  localparam SERVICE_LIMIT = 2000;
  localparam real WORD_HZ = 16.368e6 / 4294967296.0;
  localparam int MEAN_DUMPS = 200;

  `include "loop_closed_harness.svh"

  // scenario bounds
  int lock_by_default;
  real frequency_tolerance;
  real false_lock_hz;
  int n_lock;

  // channel plan from the modes section
  int plan_prn[NCH];
  longint plan_data[NCH];
  int plan_lock_by[NCH];
  int plan_hold[NCH];
  int plan_settle[NCH];
  int plan_blank_from[NCH];
  int plan_blank_dumps[NCH];
  int plan_after[NCH];
  int plan_step_at[NCH];
  real plan_step_hz[NCH];
  int plan_relock_by[NCH];
  real plan_relock_hz[NCH];
  real plan_relock_chip[NCH];
  real plan_range_hz[NCH];

  // signal truth as it stands, and what each channel showed
  real sig[NCH][7];
  int end_dump[NCH];
  int blank_start[NCH];
  int blank_end[NCH];
  bit blanked[NCH];
  bit prev_lock[NCH];
  bit prev_fll[NCH];
  int trial_run[NCH];
  int lock_start[NCH];
  int first_lock[NCH];
  int declared[NCH];
  int lost_count[NCH];
  int failed_trials[NCH];
  int last_unlocked[NCH];
  int short_holds[NCH];
  real return_carrier[NCH];
  real return_code[NCH];
  bit relock_due[NCH];
  bit lost_in_blank[NCH];
  real range_worst[NCH];
  int range_breaks[NCH];
  real frequency_sum[NCH];
  int frequency_count[NCH];
  int events_seen[NCH];

  // events and status outputs against the commit clock
  logic [NCH-1:0] lock_seen;
  logic [NCH-1:0] fll_seen;
  logic commit_seen = 0;
  logic [`MW_CH_W-1:0] commit_ch_seen = 0;
  bit outputs_known = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < NCH; c++) begin
        if (lock_lost_evt[c]) begin
          events_seen[c]++;
          checks++;
          if (!(m_upd_valid && m_upd_ch == c)) begin
            errors++;
            $display("ERROR: lock_lost_evt[%0d] outside a commit clock of its channel", c);
          end
        end
        if (outputs_known && (ch_lock[c] != lock_seen[c] || ch_fll[c] != fll_seen[c])) begin
          checks++;
          if (!(commit_seen && commit_ch_seen == c)) begin
            errors++;
            $display("ERROR: channel %0d status changed outside the clock after its commit", c);
          end
        end
      end
      lock_seen <= ch_lock;
      fll_seen <= ch_fll;
      commit_seen <= m_upd_valid;
      commit_ch_seen <= m_upd_ch;
      outputs_known <= 1;
    end
  end

  function automatic real absolute(real value);
    return value < 0.0 ? -value : value;
  endfunction

  task automatic signal_on(int ch);
    mw_sig_config(ch, plan_prn[ch], sig[ch][0], sig[ch][1], sig[ch][2], sig[ch][3], sig[ch][4],
                  sig[ch][5], sig[ch][6]);
    mw_sig_data(ch, plan_data[ch]);
  endtask

  // the signal changes frequency at sample n with its carrier and code phases kept
  task automatic signal_step(int ch, longint n, real step_hz);
    real t;
    real chip_step;
    t = real'(n) / 16.368e6;
    chip_step = step_hz / 1540.0;
    sig[ch][3] = sig[ch][3] - step_hz * t;
    sig[ch][3] = sig[ch][3] - $floor(sig[ch][3]);
    sig[ch][4] = sig[ch][4] + step_hz;
    sig[ch][0] = sig[ch][0] - chip_step * t;
    sig[ch][1] = sig[ch][1] + chip_step;
    signal_on(ch);
  endtask

  task automatic start_blank(int ch, int dump);
    blanked[ch] = 1;
    blank_start[ch] = dump;
    blank_end[ch] = dump + plan_blank_dumps[ch];
    end_dump[ch] = blank_end[ch] + plan_after[ch];
    mw_sig_config(ch, 0, 0.0, 0.0, 0.0, 0.0, 0.0, 0.0, 0.0);
    $display("channel %0d: signal removed after dump %0d (lock %0d, fll %0d)", ch, dump,
             prev_lock[ch], prev_fll[ch]);
  endtask

  task automatic end_blank(int ch, int dump, longint sample, real carrier);
    blanked[ch] = 0;
    signal_on(ch);
    return_carrier[ch] = carrier - sig[ch][4];
    return_code[ch] = code_error_chips(ch, sample);
    relock_due[ch] = plan_relock_by[ch] > 0 &&
        (plan_relock_hz[ch] == 0.0 || absolute(return_carrier[ch]) <= plan_relock_hz[ch]) &&
        (plan_relock_chip[ch] == 0.0 || absolute(return_code[ch]) <= plan_relock_chip[ch]);
    last_unlocked[ch] = dump;
    frequency_sum[ch] = 0.0;
    frequency_count[ch] = 0;
    $display(
        "channel %0d: signal back after dump %0d, carrier %.1f Hz and code %.3f chip off, lock %0d, relock %s",
        ch, dump, return_carrier[ch], return_code[ch], prev_lock[ch],
        relock_due[ch] ? "required" : "not required");
  endtask

  // status after a commit against the mode rules
  task automatic observe(int ch, int dump, bit lock, bit fll, bit lost, real carrier);
    bit  trial;
    real offset;
    trial  = !lock && !fll;
    offset = carrier - sig[ch][4];
    checks += 4;

    if (lock && fll) begin
      errors++;
      $display("ERROR: channel %0d dump %0d: ch_lock and ch_fll both set", ch, dump);
    end
    if (dump == 1 && !(fll && !lock)) begin
      errors++;
      $display("ERROR: channel %0d: the seeded dump left lock %0d fll %0d, not the wide mode", ch,
               lock, fll);
    end

    // a loss only from lock, with its event, into the wide mode
    if (lost && !(prev_lock[ch] && !lock && fll)) begin
      errors++;
      $display("ERROR: channel %0d dump %0d: lock_lost_evt with lock %0d -> %0d, fll %0d", ch,
               dump, prev_lock[ch], lock, fll);
    end
    if (prev_lock[ch] && !lock) begin
      lost_count[ch]++;
      if (!lost) begin
        errors++;
        $display("ERROR: channel %0d dump %0d: lock left without lock_lost_evt", ch, dump);
      end
      if (blanked[ch]) lost_in_blank[ch] = 1;
      else if (plan_hold[ch] > 0 && dump - lock_start[ch] < plan_hold[ch]) begin
        errors++;
        short_holds[ch]++;
        $display("ERROR: channel %0d: lock declared at dump %0d lost at dump %0d, held %0d of %0d",
                 ch, lock_start[ch], dump, dump - lock_start[ch], plan_hold[ch]);
      end
    end

    // lock only after a trial of exactly N_LOCK dumps
    if (!prev_lock[ch] && lock) begin
      declared[ch]++;
      lock_start[ch] = dump;
      if (first_lock[ch] == 0) first_lock[ch] = dump;
      if (trial_run[ch] != n_lock) begin
        errors++;
        $display("ERROR: channel %0d dump %0d: lock declared after %0d trial dumps, N_LOCK %0d",
                 ch, dump, trial_run[ch], n_lock);
      end
      if (blanked[ch]) begin
        errors++;
        $display("ERROR: channel %0d dump %0d: lock declared without a signal", ch, dump);
      end
      $display("channel %0d: lock declared at dump %0d, carrier %.1f Hz off", ch, dump, offset);
    end
    if (trial) begin
      trial_run[ch]++;
      if (trial_run[ch] > n_lock) begin
        errors++;
        $display("ERROR: channel %0d dump %0d: trial longer than N_LOCK", ch, dump);
      end
    end else begin
      if (trial_run[ch] > 0 && !lock) failed_trials[ch]++;
      trial_run[ch] = 0;
    end

    // no phase lock nearer the alias than the signal
    if (lock && !blanked[ch] && (offset > false_lock_hz || offset < -false_lock_hz)) begin
      errors++;
      if (errors < 40)
        $display(
            "ERROR: channel %0d dump %0d locked with the carrier %.1f Hz off", ch, dump, offset
        );
    end

    // frequency held within range after a loss without signal
    if (blanked[ch] && plan_range_hz[ch] > 0.0 && !lock && lost_in_blank[ch]) begin
      if (absolute(offset) > range_worst[ch]) range_worst[ch] = absolute(offset);
      if (absolute(offset) > plan_range_hz[ch]) range_breaks[ch]++;
    end

    if (!lock && !blanked[ch]) last_unlocked[ch] = dump;
    if (!blanked[ch] && dump > end_dump[ch] - MEAN_DUMPS) begin
      frequency_sum[ch] += offset;
      frequency_count[ch]++;
    end
    prev_lock[ch] = lock;
    prev_fll[ch]  = fll;
  endtask

  task automatic read_plan(input int fd, input int nch);
    int code;
    int ch;
    for (int k = 0; k < nch; k++) begin
      int prn;
      longint data;
      int values[9];
      real hz[4];
      code = $fscanf(
          fd,
          " %d %d %h %d %d %d %d %d %d %d %f %d %f %f %f",
          ch,
          prn,
          data,
          values[0],
          values[1],
          values[2],
          values[3],
          values[4],
          values[5],
          values[6],
          hz[0],
          values[7],
          hz[1],
          hz[2],
          hz[3]
      );
      if (code != 15) $fatal(1, "modes.txt: bad plan line %0d", k);
      if (ch < 0 || ch >= NCH) $fatal(1, "modes.txt: plan line %0d names channel %0d", k, ch);
      plan_prn[ch] = prn;
      plan_data[ch] = data;
      plan_lock_by[ch] = values[0];
      plan_hold[ch] = values[1];
      plan_settle[ch] = values[2];
      plan_blank_from[ch] = values[3];
      plan_blank_dumps[ch] = values[4];
      plan_after[ch] = values[5];
      plan_step_at[ch] = values[6];
      plan_step_hz[ch] = hz[0];
      plan_relock_by[ch] = values[7];
      plan_relock_hz[ch] = hz[1];
      plan_relock_chip[ch] = hz[2];
      plan_range_hz[ch] = hz[3];
    end
  endtask

  initial begin
    int fd;
    int code;
    int unused_int[3];
    real unused_real[3];
    longint longest;

    if (!$value$plusargs("out=%s", out_dir)) $fatal(1, "no +out=DIR");
    open_scenario("modes.txt", fd);
    n_lock = cfg[6][19:12];
    code   = $fscanf(fd, " %d %f %f", seed, sigma, threshold);
    if (code != 3) $fatal(1, "modes.txt: bad noise line");
    code = $fscanf(
        fd,
        " %d %f %d %f %f %f",
        lock_by_default,
        frequency_tolerance,
        unused_int[0],
        unused_real[0],
        unused_real[1],
        false_lock_hz
    );
    if (code != 6) $fatal(1, "modes.txt: bad bounds line");
    code = $fscanf(fd, " %f %d %f", bandwidth, unused_int[1], unused_real[2]);
    if (code != 3) $fatal(1, "modes.txt: bad front-end line");

    reset_models();
    start_channels(fd, "modes.txt", nch, tick0, used, sig);
    read_plan(fd, nch);
    $fclose(fd);

    longest = dumps;
    for (int c = 0; c < NCH; c++) begin
      end_dump[c] = dumps;
      blanked[c] = 0;
      blank_start[c] = 0;
      blank_end[c] = 0;
      prev_lock[c] = 0;
      prev_fll[c] = 0;
      trial_run[c] = 0;
      lock_start[c] = 0;
      first_lock[c] = 0;
      declared[c] = 0;
      lost_count[c] = 0;
      failed_trials[c] = 0;
      last_unlocked[c] = 0;
      short_holds[c] = 0;
      relock_due[c] = 0;
      lost_in_blank[c] = 0;
      range_worst[c] = 0.0;
      range_breaks[c] = 0;
      frequency_sum[c] = 0.0;
      frequency_count[c] = 0;
      events_seen[c] = 0;
      if (used[c] && plan_blank_dumps[c] > 0) begin
        if (plan_blank_from[c] > 0) begin
          end_dump[c] = plan_blank_from[c] + plan_blank_dumps[c] + plan_after[c];
        end else begin
          end_dump[c] = dumps + plan_blank_dumps[c] + plan_after[c];
        end
        if (end_dump[c] > longest) longest = end_dump[c];
      end
    end
    cycle_limit = 64'd400 * longest * nch + 100_000;

    release_reset();

    sample = 0;
    forever begin
      int done;
      done = 1;
      for (int c = 0; c < NCH; c++) if (used[c] && served[c] < end_dump[c]) done = 0;
      if (done) break;
      run_bank();
      for (int e = 0; e < pending_total; e++) begin
        int ch;
        longint d[11];
        bit lost;
        real carrier;
        if (!dump_event(e, ch)) continue;
        take_dump(ch, d);
        if (served[ch] >= end_dump[ch]) continue;
        served[ch]++;

        present_dump(ch, d);
        checks++;
        if (m_upd_ch != ch || m_upd_gen != d[0])
          $fatal(1, "update of channel %0d while serving channel %0d", m_upd_ch, ch);
        lost = lock_lost_evt[ch];
        carrier = real'(m_upd_carr) * WORD_HZ;
        return_update();
        observe(ch, served[ch], ch_lock[ch], ch_fll[ch], lost, carrier);

        // signal plan for the samples after this dump
        if (plan_step_at[ch] > 0 && served[ch] == plan_step_at[ch]) begin
          checks++;
          if (!(ch_fll[ch] && !ch_lock[ch])) begin
            errors++;
            $display("ERROR: channel %0d not in the planned mode at the step (lock %0d, fll %0d)",
                     ch, ch_lock[ch], ch_fll[ch]);
          end
          signal_step(ch, sample, plan_step_hz[ch]);
          $display("channel %0d: signal stepped by %.1f Hz after dump %0d (lock %0d, fll %0d)", ch,
                   plan_step_hz[ch], served[ch], ch_lock[ch], ch_fll[ch]);
        end
        if (plan_blank_dumps[ch] > 0 && blank_start[ch] == 0) begin
          if (plan_blank_from[ch] > 0 && served[ch] == plan_blank_from[ch]) begin
            checks++;
            if (plan_range_hz[ch] > 0.0 ? !ch_lock[ch] : !(ch_fll[ch] && !ch_lock[ch])) begin
              errors++;
              $display(
                  "ERROR: channel %0d not in the planned mode at the blank (lock %0d, fll %0d)",
                  ch, ch_lock[ch], ch_fll[ch]);
            end
            start_blank(ch, served[ch]);
          end else if (plan_blank_from[ch] < 0 && !ch_lock[ch] && !ch_fll[ch]) begin
            start_blank(ch, served[ch]);
          end
        end else if (blanked[ch] && served[ch] == blank_end[ch]) begin
          end_blank(ch, served[ch], sample, carrier);
        end
        repeat (20) @(posedge clk);
      end
      close_frame();
    end
    repeat (10) @(posedge clk);

    // a blank test must see at least one return inside the pull-in range
    begin
      int blanks = 0;
      int relocks = 0;
      for (int c = 0; c < NCH; c++) begin
        if (used[c] && plan_blank_dumps[c] > 0 && plan_relock_by[c] > 0) blanks++;
        if (used[c] && relock_due[c]) relocks++;
      end
      if (blanks > 0) begin
        checks++;
        $display("relock checked on %0d of %0d channels", relocks, blanks);
        if (relocks == 0) begin
          errors++;
          $display(
              "ERROR: no channel came back inside the pull-in range, so no relock was checked");
        end
      end
    end

    // lock time, hold, settling and return per channel
    for (int c = 0; c < NCH; c++) begin
      real mean;
      if (!used[c]) continue;
      mean = frequency_sum[c] / real'(frequency_count[c] > 0 ? frequency_count[c] : 1);
      $display(
          "channel %0d: %.1f dB-Hz, first lock at dump %0d, %0d declared, %0d lost, %0d events, %0d failed trials, last %0d dumps %.2f Hz off, %0d dumps",
          c, sig[c][6], first_lock[c], declared[c], lost_count[c], events_seen[c],
          failed_trials[c], frequency_count[c], mean, served[c]);
      checks++;
      if (served[c] != end_dump[c]) begin
        errors++;
        $display("ERROR: channel %0d served %0d dumps of %0d", c, served[c], end_dump[c]);
      end
      if (events_seen[c] != lost_count[c]) begin
        errors++;
        $display("ERROR: channel %0d: %0d lock_lost_evt pulses for %0d losses", c, events_seen[c],
                 lost_count[c]);
      end
      if (plan_lock_by[c] > 0) begin
        checks++;
        if (first_lock[c] == 0 || first_lock[c] > plan_lock_by[c]) begin
          errors++;
          $display("ERROR: channel %0d: first lock at dump %0d, bound %0d", c, first_lock[c],
                   plan_lock_by[c]);
        end
      end
      if (prev_lock[c] && plan_hold[c] > 0 && end_dump[c] - lock_start[c] < plan_hold[c])
        $display(
            "channel %0d: lock declared at dump %0d held to the end, %0d dumps",
            c,
            lock_start[c],
            end_dump[c] - lock_start[c]
        );
      if (plan_settle[c]) begin
        checks += 2;
        if (last_unlocked[c] >= plan_lock_by[c]) begin
          errors++;
          $display("ERROR: channel %0d unlocked at dump %0d, after the bound %0d", c,
                   last_unlocked[c], plan_lock_by[c]);
        end
        if (frequency_count[c] == 0 || absolute(mean) > frequency_tolerance) begin
          errors++;
          $display("ERROR: channel %0d carrier %.2f Hz off over its last dumps, bound %.2f Hz", c,
                   mean, frequency_tolerance);
        end
      end
      if (plan_blank_dumps[c] > 0) begin
        checks++;
        if (blank_start[c] == 0 || blanked[c]) begin
          errors++;
          $display("ERROR: channel %0d: the planned blank did not run", c);
          continue;
        end
        if (plan_range_hz[c] > 0.0) begin
          checks += 2;
          $display(
              "channel %0d: carrier at most %.1f Hz off while the signal was gone after a loss", c,
              range_worst[c]);
          if (!lost_in_blank[c]) begin
            errors++;
            $display("ERROR: channel %0d kept its lock without a signal", c);
          end
          if (range_breaks[c] > 0) begin
            errors++;
            $display("ERROR: channel %0d: %0d dumps without signal beyond %.1f Hz (worst %.1f Hz)",
                     c, range_breaks[c], plan_range_hz[c], range_worst[c]);
          end
        end
        if (relock_due[c]) begin
          checks += 2;
          if (last_unlocked[c] >= blank_end[c] + plan_relock_by[c]) begin
            errors++;
            $display("ERROR: channel %0d unlocked at dump %0d, %0d dumps after the signal returned",
                     c, last_unlocked[c], last_unlocked[c] - blank_end[c]);
          end
          if (frequency_count[c] == 0 || absolute(mean) > frequency_tolerance) begin
            errors++;
            $display("ERROR: channel %0d carrier %.2f Hz off after the return, bound %.2f Hz", c,
                     mean, frequency_tolerance);
          end
        end
      end
    end

    finish_test("errors");
  end

endmodule
