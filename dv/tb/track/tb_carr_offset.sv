`include "mw_defs.vh"

module tb_carr_offset;

  localparam NCO_W = `MW_NCO_W;
  localparam UNITS = 4096;
  localparam SAMPLES = 3 * UNITS;
  localparam SAMPLE_CLOCKS = 5;
  localparam WATCHDOG_CLOCKS = (SAMPLES + 200) * SAMPLE_CLOCKS;
  localparam [NCO_W-1:0] CARR_WORD = 32'h4019_e377;

  `include "channel_harness.svh"

  real mean_angle[UNITS];
  real bound_max;
  real bound_rms;
  int  seed;

  task automatic load_means();
    string out_dir;
    int fd;
    int code;
    if (!$value$plusargs("out=%s", out_dir)) $fatal(1, "no +out=DIR");
    fd = $fopen({out_dir, "/means.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/means.txt", out_dir);
    code = $fscanf(fd, "%d %f %f\n", seed, bound_max, bound_rms);
    if (code != 3) $fatal(1, "means.txt: bad header");
    for (int index = 0; index < UNITS; index++) begin
      code = $fscanf(fd, "%f\n", mean_angle[index]);
      if (code != 1) $fatal(1, "means.txt: short at %0d", index);
    end
    $fclose(fd);
  endtask

  // mean replica of every processed sample against its nco phase
  int processed = 0;
  real square_sum = 0.0;
  real largest = 0.0;
  bit seen[UNITS];

  always @(posedge clk) begin
    if (u_channel.advance) begin
      int  position;
      int  index;
      real phase;
      real error;
      position = int'(u_channel.carr_phase_reg[NCO_W-1:NCO_W-12]);
      index = (int'(u_channel.carr_base_reg) + 255) % UNITS;
      phase = real'(u_channel.carr_phase_reg) / 1048576.0;
      error = mean_angle[index] - phase;
      if (error >= UNITS / 2) error = error - UNITS;
      if (error < -UNITS / 2) error = error + UNITS;
      if (error < 0) error = -error;
      seen[position] = 1'b1;
      square_sum = square_sum + error * error;
      if (error > largest) largest = error;
      checks++;
      processed++;
      if (error > bound_max) begin
        errors++;
        if (errors <= 10) begin
          $display("ERROR: phase %0.3f units, table index %0d, mean replica %0.3f units off",
                   phase, index, error);
        end
      end
    end
  end

  // start, then samples five clocks apart
  initial begin
    int  positions;
    real rms;
    load_means();
    void'($urandom(seed));
    start_carr = CARR_WORD;
    start_code = 32'h1000_0000;
    for (int word = 0; word < 32; word++) code_words[word] = 32'd0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    load_start();
    for (int number = 0; number < SAMPLES + 40; number++) send_sample(SAMPLE_CLOCKS);
    repeat (4) @(posedge clk);

    positions = 0;
    for (int position = 0; position < UNITS; position++) begin
      if (seen[position]) positions++;
    end
    checks++;
    if (positions != UNITS) begin
      errors++;
      $display("ERROR: %0d of %0d phase positions reached", positions, UNITS);
    end
    rms = $sqrt(square_sum / (processed > 0 ? processed : 1));
    checks++;
    if (processed < SAMPLES || rms > bound_rms) begin
      errors++;
      $display("ERROR: %0d samples, mean replica %0.4f units rms (bound %0.4f)", processed, rms,
               bound_rms);
    end
    $display("%0d samples, mean replica within %0.4f deg of the nco phase, %0.4f deg rms",
             processed, largest * 360.0 / UNITS, rms * 360.0 / UNITS);
    finish_test();
  end

endmodule
