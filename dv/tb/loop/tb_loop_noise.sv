`include "mw_defs.vh"

module tb_loop_noise;

  localparam NCH = `MW_NCH;
  localparam SERVICE_LIMIT = 2000;

  `include "loop_closed_harness.svh"

  // closed loop as in tb_loop_closed, with the tracking error of every dump written out
  initial begin
    int fd;
    int trace;
    int code;
    int updates;

    if (!$value$plusargs("out=%s", out_dir)) $fatal(1, "no +out=DIR");
    open_scenario("noise.txt", fd);
    code = $fscanf(fd, " %d %f %f %f", seed, sigma, threshold, bandwidth);
    if (code != 4) $fatal(1, "noise.txt: bad noise line");
    cycle_limit = 64'd400 * dumps * nch + 100_000;

    trace = $fopen({out_dir, "/errors.txt"}, "w");
    if (trace == 0) $fatal(1, "cannot write %s/errors.txt", out_dir);

    reset_models();
    updates = 0;
    begin
      real signal[NCH][7];
      start_channels(fd, "noise.txt", nch, tick0, used, signal);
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
        real carrier_error;
        real code_error;
        logic lost;
        if (!dump_event(e, ch)) continue;

        // NCO phases for the sample after the dump, against the signal at that sample
        mw_sig_error(ch, ch, sample, carrier_error, code_error);
        take_dump(ch, d);
        if (served[ch] >= dumps) continue;
        served[ch]++;

        present_dump(ch, d);
        if (m_upd_ch != ch || m_upd_gen != d[0])
          $fatal(1, "update of channel %0d while serving channel %0d", m_upd_ch, ch);
        lost = lock_lost_evt[ch];
        return_update();
        updates++;
        $fdisplay(trace, "%0d %0d %0d %0d %0d %0d %.9e %.9e", ch, served[ch], sample, ch_lock[ch],
                  lost, ch_cn0[ch*`MW_CN0_W+:`MW_CN0_W], carrier_error, code_error);
        repeat (20) @(posedge clk);
      end
      close_frame();
    end
    $fclose(trace);
    $display("%0d updates, %0d samples", updates, sample);
    if (updates != nch * dumps) $fatal(1, "%0d updates for %0d dumps", updates, nch * dumps);
    $display("TEST PASSED");
    $finish;
  end

endmodule
