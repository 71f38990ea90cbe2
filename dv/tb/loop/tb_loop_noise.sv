`include "mw_defs.vh"

module tb_loop_noise;

  localparam NCH = `MW_NCH;
  localparam SERVICE_LIMIT = 2000;

  `include "loop_closed_harness.svh"

  import "DPI-C" function void mw_sig_error(
    input int index,
    input int ch,
    input longint n,
    output real carrier,
    output real code
  );
  import "DPI-C" function void mw_sig_filter(input real bandwidth_hz);

  longint cycle = 0;
  longint cycle_limit = 5_000_000;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > cycle_limit) $fatal(1, "watchdog: no end after %0d cycles", cycle_limit);
  end

  // closed loop as in tb_loop_closed, with the tracking error of every dump written out
  initial begin
    string out_dir;
    int fd;
    int trace;
    int code;
    longint unsigned tick0;
    int nch;
    int dumps;
    int served[NCH];
    int used[NCH];
    int updates;
    longint seed;
    real sigma;
    real threshold;
    real bandwidth;
    longint sample;
    int pending_total;
    bit idle;

    if (!$value$plusargs("out=%s", out_dir)) $fatal(1, "no +out=DIR");
    fd = $fopen({out_dir, "/noise.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/noise.txt", out_dir);
    code = $fscanf(fd, "%h %d %d\n", tick0, nch, dumps);
    if (code != 3) $fatal(1, "noise.txt: bad first line");
    for (int i = 0; i < 9; i++) begin
      code = $fscanf(fd, " %h", cfg[i]);
      if (code != 1) $fatal(1, "noise.txt: bad configuration line");
    end
    code = $fscanf(fd, " %d %f %f %f", seed, sigma, threshold, bandwidth);
    if (code != 4) $fatal(1, "noise.txt: bad noise line");
    cycle_limit = 64'd400 * dumps * nch + 100_000;

    trace = $fopen({out_dir, "/errors.txt"}, "w");
    if (trace == 0) $fatal(1, "cannot write %s/errors.txt", out_dir);

    mw_bank_reset();
    mw_sig_clear();
    mw_sig_noise(seed, sigma, threshold);
    mw_sig_filter(bandwidth);
    updates = 0;
    for (int c = 0; c < NCH; c++) begin
      served[c] = 0;
    end
    begin
      real signal[NCH][7];
      start_channels(fd, "noise.txt", nch, tick0, used, signal);
    end
    $fclose(fd);

    repeat (5) @(posedge clk);
    rst_n <= 1;

    sample = 0;
    forever begin
      int done;
      done = 1;
      for (int c = 0; c < NCH; c++) if (used[c] && served[c] < dumps) done = 0;
      if (done) break;
      sample += mw_bank_run(sample, 100000, tick0 + 1000 + 5 * sample);
      pending_total = mw_bank_event_count();
      idle = 0;
      for (int e = 0; e < pending_total; e++) begin
        int kind;
        int ch;
        longint v[8];
        longint d[11];
        real carrier_error;
        real code_error;
        logic lost;
        mw_bank_event(e, kind, ch, v[0], v[1], v[2], v[3], v[4], v[5], v[6], v[7]);
        if (kind != 0) continue;

        // NCO phases for the sample after the dump, against the signal at that sample
        mw_sig_error(ch, ch, sample, carrier_error, code_error);
        mw_bank_dump(ch, d[0], d[1], d[2], d[3], d[4], d[5], d[6], d[7], d[8], d[9], d[10]);
        mw_bank_ack(ch);
        if (served[ch] >= dumps) continue;
        served[ch]++;

        present_dump(ch, d);
        if (m_upd_ch != ch || m_upd_gen != d[0])
          $fatal(1, "update of channel %0d while serving channel %0d", m_upd_ch, ch);
        lost = lock_lost_evt[ch];
        mw_bank_update(m_upd_ch, m_upd_gen, m_upd_carr, m_upd_code);
        void'(mw_bank_clock(0, 0, tick0 + 1000 + 5 * sample - 1, 0));
        idle = 1;
        @(posedge clk);
        updates++;
        $fdisplay(trace, "%0d %0d %0d %0d %0d %0d %.9e %.9e", ch, served[ch], sample, ch_lock[ch],
                  lost, ch_cn0[ch*`MW_CN0_W+:`MW_CN0_W], carrier_error, code_error);
        repeat (20) @(posedge clk);
      end

      // the bank drops a sample in the clock after a used one, so the frame gets an idle clock
      if (!idle) void'(mw_bank_clock(0, 0, tick0 + 1000 + 5 * sample - 1, 0));
    end
    $fclose(trace);
    $display("%0d updates, %0d samples", updates, sample);
    if (updates != nch * dumps) $fatal(1, "%0d updates for %0d dumps", updates, nch * dumps);
    $display("TEST PASSED");
    $finish;
  end

endmodule
