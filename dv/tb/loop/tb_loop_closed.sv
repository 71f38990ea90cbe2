`include "mw_defs.vh"

module tb_loop_closed;

  localparam NCH = `MW_NCH;
  localparam SERVICE_LIMIT = 2000;

  `include "loop_closed_harness.svh"

  // expected updates and records, in order per channel
  typedef logic [63:0] row_t[12];
  typedef struct {
    int kind;
    int ch;
    logic [63:0] value[12];
  } entry_t;
  entry_t rows[$];
  int cursor[2][NCH];
  row_t record_open;
  int record_words = 0;
  int record_ch = 0;

  // pull-in and C/N0 bounds, and what each channel reached
  int lock_by;
  real frequency_tolerance;
  int cn0_from;
  real cn0_low;
  real cn0_high;
  real false_lock_hz;
  int hold_lock;
  real truth_carrier[NCH];
  real truth_cn0[NCH];
  int locked_from[NCH];
  int lock_losses[NCH];
  real frequency_sum[NCH];
  int frequency_count[NCH];
  real cn0_sum[NCH];
  int cn0_count[NCH];

  // signal changes by channel and dump, and the lock bound each channel is held to
  int change_count;
  int change_ch[$];
  int change_dump[$];
  int change_kind[$];
  int change_prn[$];
  longint change_data[$];
  real change_signal[$][7];
  int change_lock_after[$];
  real change_range[$];
  int lock_bound[NCH];
  logic [`MW_NCO_W-1:0] last_carr[NCH];

  // code error against the signal's truth, from dump bias_from on
  int bias_from;
  real bias_limit;
  real truth_code[NCH][3];
  real code_error_sum[NCH];
  real code_error_square[NCH];
  int code_error_count[NCH];

  function automatic real code_error_ns(int ch, longint samples);
    return code_error_chips(ch, samples) * 1.0e9 / 1.023e6;
  endfunction

  task automatic load_expected(string out_dir);
    int fd;
    int code;
    entry_t entry;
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
      rows.push_back(entry);
    end
    $fclose(fd);
    for (int k = 0; k < 2; k++) for (int c = 0; c < NCH; c++) cursor[k][c] = 0;
  endtask

  // the next expected row of a kind and channel, in file order
  function automatic bit next_row(int kind, int ch, output row_t value);
    for (int i = cursor[kind][ch]; i < rows.size(); i++) begin
      if (rows[i].kind == kind && rows[i].ch == ch) begin
        value = rows[i].value;
        cursor[kind][ch] = i + 1;
        return 1;
      end
    end
    cursor[kind][ch] = rows.size();
    return 0;
  endfunction

  function automatic int rows_left(int kind, int ch);
    int count = 0;
    for (int i = cursor[kind][ch]; i < rows.size(); i++)
    if (rows[i].kind == kind && rows[i].ch == ch) count++;
    return count;
  endfunction

  // records from the engine
  always @(posedge clk) begin
    if (rst_n && m_rec_valid) begin
      if (m_rec_first) begin
        if (record_words > 0) check_record();
        record_open = '{default: 0};
        record_words = 0;
        record_ch = m_rec_data[27:24];
      end
      if (record_words < 11) begin
        record_open[record_words+1] = m_rec_data;
        record_words++;
        record_open[0] = record_words;
      end
    end
  end

  function automatic void check_record();
    row_t want;
    checks++;
    if (!next_row(1, record_ch, want)) begin
      errors++;
      $display("ERROR: unexpected record of channel %0d", record_ch);
      return;
    end
    if (want != record_open) begin
      errors++;
      $display("ERROR: channel %0d record %p, expected %p", record_ch, record_open, want);
    end
  endfunction

  task automatic load_changes(string out_dir);
    int fd;
    int code;
    fd = $fopen({out_dir, "/signal_changes.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/signal_changes.txt", out_dir);
    code = $fscanf(fd, "%d", change_count);
    if (code != 1) $fatal(1, "signal_changes.txt: no count");
    for (int i = 0; i < change_count; i++) begin
      int ch;
      int dump;
      int kind;
      int prn;
      longint data;
      real v[7];
      int lock_after;
      real range_hz;
      code = $fscanf(
          fd,
          " %d %d %d %d %h %f %f %f %f %f %f %f %d %f",
          ch,
          dump,
          kind,
          prn,
          data,
          v[0],
          v[1],
          v[2],
          v[3],
          v[4],
          v[5],
          v[6],
          lock_after,
          range_hz
      );
      if (code != 14) $fatal(1, "signal_changes.txt: bad line %0d", i);
      change_ch.push_back(ch);
      change_dump.push_back(dump);
      change_kind.push_back(kind);
      change_prn.push_back(prn);
      change_data.push_back(data);
      change_signal.push_back(v);
      change_lock_after.push_back(lock_after);
      change_range.push_back(range_hz);
    end
    $fclose(fd);
  endtask

  // a blank, or the signal restored with a carrier step; a pull-in check holds the channel to lock
  // only if its carrier word lies within the pull-in range of the signal when it returns
  task automatic apply_changes(int ch, int dump, longint sample);
    for (int i = 0; i < change_ch.size(); i++) begin
      real v[7];
      real offset;
      if (change_ch[i] != ch || change_dump[i] != dump) continue;
      v = change_signal[i];
      if (change_kind[i] == 0) begin
        mw_sig_config(ch, 0, v[0], v[1], v[2], v[3], v[4], v[5], v[6]);
        $display("channel %0d: signal blanked at dump %0d", ch, dump);
        continue;
      end
      mw_sig_config(ch, change_prn[i], v[0], v[1], v[2], v[3], v[4], v[5], v[6]);
      mw_sig_data(ch, change_data[i]);
      truth_carrier[ch] = v[4];
      if (change_lock_after[i] == 0) continue;
      offset = real'(last_carr[ch]) * 16.368e6 / 4294967296.0 - v[4];
      if (offset <= change_range[i] && offset >= -change_range[i]) begin
        lock_bound[ch] = dump + change_lock_after[i];
        $display(
            "channel %0d: signal at %.1f Hz from dump %0d, carrier %.1f Hz off, lock bound %0d",
            ch, v[4], dump, offset, lock_bound[ch]);
      end else begin
        lock_bound[ch] = 0;
        $display(
            "channel %0d: signal at %.1f Hz from dump %0d, carrier %.1f Hz off, outside the pull-in range",
            ch, v[4], dump, offset);
      end
    end
  endtask

  // closed loop: run the C channel to its next dump, let the engine serve it, feed the words back
  initial begin
    int fd;
    int code;

    if (!$value$plusargs("out=%s", out_dir)) $fatal(1, "no +out=DIR");
    load_expected(out_dir);
    open_scenario("closed.txt", fd);
    code = $fscanf(fd, " %d %f %f", seed, sigma, threshold);
    if (code != 3) $fatal(1, "closed.txt: bad noise line");
    code = $fscanf(
        fd,
        " %d %f %d %f %f %f %d",
        lock_by,
        frequency_tolerance,
        cn0_from,
        cn0_low,
        cn0_high,
        false_lock_hz,
        hold_lock
    );
    if (code != 7) $fatal(1, "closed.txt: bad bounds line");
    code = $fscanf(fd, " %f %d %f", bandwidth, bias_from, bias_limit);
    if (code != 3) $fatal(1, "closed.txt: bad front-end line");
    load_changes(out_dir);

    reset_models();
    for (int c = 0; c < NCH; c++) begin
      locked_from[c] = 0;
      lock_losses[c] = 0;
      frequency_sum[c] = 0.0;
      frequency_count[c] = 0;
      cn0_sum[c] = 0.0;
      cn0_count[c] = 0;
      code_error_sum[c] = 0.0;
      code_error_square[c] = 0.0;
      code_error_count[c] = 0;
      lock_bound[c] = lock_by;
      last_carr[c] = 0;
    end
    begin
      real signal[NCH][7];
      start_channels(fd, "closed.txt", nch, tick0, used, signal);
      for (int c = 0; c < NCH; c++) begin
        truth_carrier[c] = signal[c][4];
        truth_cn0[c] = signal[c][6];
        for (int i = 0; i < 3; i++) truth_code[c][i] = signal[c][i];
      end
    end
    $fclose(fd);

    release_reset();

    sample = 0;
    forever begin
      int done;
      done = 1;
      for (int c = 0; c < NCH; c++) if (used[c] && served[c] < dumps) done = 0;
      if (done) break;
      run_bank();
      for (int e = 0; e < pending_total; e++) begin
        int ch;
        longint d[11];
        if (!dump_event(e, ch)) continue;
        take_dump(ch, d);
        if (served[ch] >= dumps) continue;
        served[ch]++;
        apply_changes(ch, served[ch], sample);
        if (bias_from > 0 && served[ch] > bias_from) begin
          real error;
          error = code_error_ns(ch, sample);
          code_error_sum[ch] += error;
          code_error_square[ch] += error * error;
          code_error_count[ch]++;
        end

        present_dump(ch, d);
        begin
          row_t got;
          row_t want;
          got = '{default: 0};
          got[0] = m_upd_gen;
          got[1] = m_upd_carr;
          got[2] = m_upd_code;
          got[7] = lock_lost_evt[m_upd_ch];
          last_carr[ch] = m_upd_carr;
          return_update();
          got[3] = ch_lock[m_upd_ch];
          got[4] = ch_fll[m_upd_ch];
          got[5] = ch_bitsync[m_upd_ch];
          got[6] = ch_cn0[ch*`MW_CN0_W+:`MW_CN0_W];
          if (!ch_lock[ch]) locked_from[ch] = served[ch] + 1;
          if (got[7] != 0) lock_losses[ch]++;

          // no phase lock nearer the alias than the signal
          if (false_lock_hz > 0.0 && ch_lock[ch]) begin
            real offset;
            offset = real'(m_upd_carr) * 16.368e6 / 4294967296.0 - truth_carrier[ch];
            checks++;
            if (offset > false_lock_hz || offset < -false_lock_hz) begin
              errors++;
              if (errors < 20)
                $display(
                    "ERROR: channel %0d dump %0d locked with the carrier %.1f Hz off",
                    ch,
                    served[ch],
                    offset
                );
            end
          end
          if (served[ch] > dumps - 200) begin
            frequency_sum[ch] += real'(m_upd_carr) * 16.368e6 / 4294967296.0 - truth_carrier[ch];
            frequency_count[ch]++;
          end
          if (cn0_from >= 0 && served[ch] > cn0_from && ch_cn0[ch*`MW_CN0_W+:`MW_CN0_W] != 0) begin
            cn0_sum[ch] += real'(ch_cn0[ch*`MW_CN0_W+:`MW_CN0_W]) / 10.0;
            cn0_count[ch]++;
          end
          checks++;
          if (m_upd_ch != ch || !next_row(0, ch, want)) begin
            errors++;
            $display("ERROR: update of channel %0d while serving channel %0d", m_upd_ch, ch);
          end else begin
            if (got != want) begin
              errors++;
              if (errors < 20)
                $display(
                    "ERROR: channel %0d dump %0d: update %p, expected %p", ch, served[ch], got, want
                );
            end
          end
        end
        repeat (20) @(posedge clk);
      end
      close_frame();
    end
    repeat (100) @(posedge clk);
    if (record_words > 0) check_record();

    // pull-in and C/N0 against the signal's truth
    for (int c = 0; c < NCH; c++) begin
      real frequency_error;
      real cn0_mean;
      if (!used[c] || lock_bound[c] == 0) continue;
      frequency_error = frequency_sum[c] / real'(frequency_count[c] > 0 ? frequency_count[c] : 1);
      cn0_mean = cn0_sum[c] / real'(cn0_count[c] > 0 ? cn0_count[c] : 1);
      $display(
          "channel %0d: %.1f dB-Hz, locked from dump %0d, carrier %.2f Hz off, C/N0 %.1f dB-Hz, %0d lock losses",
          c, truth_cn0[c], locked_from[c], frequency_error, cn0_mean, lock_losses[c]);
      checks += 2;

      // the signal stays, so a declared lock must hold to the end
      if (hold_lock != 0) begin
        checks++;
        if (lock_losses[c] != 0) begin
          errors++;
          $display("ERROR: channel %0d lost a declared lock %0d times with its signal present", c,
                   lock_losses[c]);
        end
      end
      if (locked_from[c] > lock_bound[c]) begin
        errors++;
        $display("ERROR: channel %0d locked only from dump %0d, bound %0d", c, locked_from[c],
                 lock_bound[c]);
      end
      if (frequency_count[c] == 0 || frequency_error > frequency_tolerance ||
          frequency_error < -frequency_tolerance) begin
        errors++;
        $display("ERROR: channel %0d carrier %.2f Hz off, bound %.2f Hz", c, frequency_error,
                 frequency_tolerance);
      end
      if (cn0_from < 0) continue;
      checks++;
      if (cn0_count[c] == 0 || cn0_mean - truth_cn0[c] < cn0_low ||
          cn0_mean - truth_cn0[c] > cn0_high) begin
        errors++;
        $display("ERROR: channel %0d C/N0 %.1f dB-Hz for %.1f dB-Hz, bounds %.1f to %.1f dB", c,
                 cn0_mean, truth_cn0[c], cn0_low, cn0_high);
      end
    end

    // code bias: every channel's mean error against the bound
    if (bias_from > 0) begin
      real square_sum = 0.0;
      int  used_count = 0;
      for (int c = 0; c < NCH; c++) begin
        real mean;
        real spread;
        real offset;
        if (!used[c]) continue;
        checks++;
        if (code_error_count[c] == 0) begin
          errors++;
          $display("ERROR: channel %0d: no code error measured", c);
          continue;
        end
        mean   = code_error_sum[c] / real'(code_error_count[c]);
        spread = $sqrt(code_error_square[c] / real'(code_error_count[c]) - mean * mean);
        offset = truth_code[c][0] * 16.0 - $floor(truth_code[c][0] * 16.0);
        $display(
            "FIGURE code error: channel %0d, samples %.4f of a sample after the chip edges, %.3f ns mean, %.3f ns rms about it, %0d dumps",
            c, offset, mean, spread, code_error_count[c]);
        square_sum += mean * mean;
        used_count++;
        if (bias_limit > 0.0 && (mean > bias_limit || mean < -bias_limit)) begin
          errors++;
          $display("ERROR: channel %0d: code bias %.3f ns beyond the bound of %.3f ns", c, mean,
                   bias_limit);
        end
      end
      if (used_count > 0)
        $display(
            "FIGURE code bias: front end %.1f MHz, rms of the mean errors %.3f ns over %0d offsets, bound %.3f ns",
            bandwidth / 1.0e6,
            $sqrt(
                square_sum / real'(used_count)
            ),
            used_count,
            bias_limit
        );
    end

    for (int c = 0; c < NCH; c++) begin
      if (rows_left(0, c) != 0 || rows_left(1, c) != 0) begin
        errors++;
        $display("ERROR: channel %0d: %0d updates and %0d records never came", c, rows_left(0, c),
                 rows_left(1, c));
      end
    end
    finish_test("mismatches");
  end

endmodule
