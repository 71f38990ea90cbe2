`include "mw_defs.vh"

module tb_code_dither;

  localparam NCO_W = `MW_NCO_W;
  localparam MAX_POINTS = 512;
  localparam SAMPLES = 3072;
  localparam DITHERS = 256;
  localparam START_CLOCKS = 40;
  localparam WATCHDOG_CLOCKS = MAX_POINTS * (2 * SAMPLES + START_CLOCKS + 200);

  `include "channel_harness.svh"

  // points and expected means
  int points;
  real tolerance;
  int point_chip[MAX_POINTS];
  logic [NCO_W-1:0] point_frac[MAX_POINTS];
  real expected[MAX_POINTS][3];

  task automatic load_inputs();
    string out_dir;
    int fd;
    int code;
    if (!$value$plusargs("out=%s", out_dir)) $fatal(1, "no +out=DIR");

    fd = $fopen({out_dir, "/code.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/code.txt", out_dir);
    for (int word = 0; word < 32; word++) begin
      code = $fscanf(fd, "%h\n", code_words[word]);
      if (code != 1) $fatal(1, "code.txt: short at word %0d", word);
    end
    $fclose(fd);

    fd = $fopen({out_dir, "/points.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/points.txt", out_dir);
    code = $fscanf(fd, "%d %f\n", points, tolerance);
    if (code != 2 || points < 1 || points > MAX_POINTS) $fatal(1, "points.txt: bad header");
    for (int point = 0; point < points; point++) begin
      code = $fscanf(
          fd,
          "%d %h %f %f %f\n",
          point_chip[point],
          point_frac[point],
          expected[point][0],
          expected[point][1],
          expected[point][2]
      );
      if (code != 5) $fatal(1, "points.txt: short at point %0d", point);
    end
    $fclose(fd);
  endtask

  // replica sums per dither value: early, prompt, late
  bit collecting = 1'b0;
  int processed = 0;
  int count[DITHERS];
  int sums[3][DITHERS];

  task automatic clear_sums();
    processed = 0;
    for (int dither = 0; dither < DITHERS; dither++) begin
      count[dither] = 0;
      for (int replica = 0; replica < 3; replica++) sums[replica][dither] = 0;
    end
  endtask

  always @(posedge clk) begin
    if (collecting && u_channel.advance) begin
      int dither;
      dither = int'(u_channel.lfsr_reg[23:16]);
      count[dither]++;
      sums[0][dither] += u_channel.chip_early ? -1 : 1;
      sums[1][dither] += u_channel.chip_prompt ? -1 : 1;
      sums[2][dither] += u_channel.chip_late ? -1 : 1;
      processed++;
    end
  end

  real largest = 0.0;

  // one fixed code phase: reset, start, then samples two clocks apart
  task automatic run_point(input int point);
    string names[3] = '{"early", "prompt", "late"};
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    start_chip <= 10'(point_chip[point]);
    start_frac <= point_frac[point];
    load_start();
    repeat (START_CLOCKS) @(posedge clk);

    clear_sums();
    collecting = 1'b1;
    while (processed < SAMPLES) send_sample(2);
    collecting = 1'b0;

    checks++;
    if (u_channel.chip_reg != 10'(point_chip[point]) ||
        u_channel.code_frac_reg != point_frac[point]) begin
      errors++;
      $display("ERROR: point %0d: code phase moved to chip %0d frac %h", point, u_channel.chip_reg,
               u_channel.code_frac_reg);
    end

    for (int dither = 0; dither < DITHERS; dither++) begin
      if (count[dither] == 0) begin
        errors++;
        $display("ERROR: point %0d: dither value %0d not reached in %0d samples", point, dither,
                 SAMPLES);
        return;
      end
    end

    for (int replica = 0; replica < 3; replica++) begin
      real mean;
      real error;
      mean = 0.0;
      for (int dither = 0; dither < DITHERS; dither++) begin
        mean += real'(sums[replica][dither]) / real'(count[dither]);
      end
      mean  = mean / DITHERS;
      error = mean - expected[point][replica];
      if (error < 0) error = -error;
      if (error > largest) largest = error;
      checks++;
      if (error > tolerance) begin
        errors++;
        if (errors <= 20) begin
          $display("ERROR: chip %0d frac %h: %s mean replica %0.5f, two-sample box %0.5f",
                   point_chip[point], point_frac[point], names[replica], mean,
                   expected[point][replica]);
        end
      end
    end
  endtask

  initial begin
    load_inputs();
    repeat (4) @(posedge clk);
    for (int point = 0; point < points; point++) run_point(point);
    $display("%0d code phases, mean replicas within %0.5f of the two-sample box (bound %0.5f)",
             points, largest, tolerance);
    finish_test();
  end

endmodule
