`include "mw_defs.vh"

module tb_carr_offset;

  localparam NCO_W = `MW_NCO_W;
  localparam UNITS = 4096;
  localparam SAMPLES = 3 * UNITS;
  localparam SAMPLE_CLOCKS = 5;
  localparam [NCO_W-1:0] CARR_WORD = 32'h4019_e377;

  logic clk = 0;
  always #5 clk = ~clk;

  logic rst_n = 1'b0;
  logic smp_valid = 1'b0;
  logic [1:0] smp_data = 2'd0;
  logic start_load = 1'b0;
  logic code_gnt = 1'b0;

  wire code_req;
  wire [4:0] code_addr;
  wire dump_pending;
  wire running;

  /* verilator lint_off PINCONNECTEMPTY */
  mw_track_channel u_channel (
      .clk            (clk),
      .rst_n          (rst_n),
      .smp_valid      (smp_valid),
      .smp_data       (smp_data),
      .tick_lo_d1     (16'd0),
      .tick_hi_d2     (32'd0),
      .epoch_stb      (1'b0),
      .enable         (1'b1),
      .carr_aid       (32'd0),
      .code_aid       (32'd0),
      .code_carry     (1'b0),
      .start_load     (start_load),
      .start_host     (1'b1),
      .start_carr     (CARR_WORD),
      .start_code     (32'h1000_0000),
      .start_chip     (10'd0),
      .start_frac     (32'd0),
      .start_tx_tick  (48'd0),
      .start_tick     (48'd0),
      .shift_valid    (1'b0),
      .shift_lo_next  (24'd0),
      .shift_hi       (24'd0),
      .upd_we         (1'b0),
      .upd_carr       (32'd0),
      .upd_code       (32'd0),
      .txc_we         (1'b0),
      .txc_ticks      (32'd0),
      .m_code_req     (code_req),
      .m_code_addr    (code_addr),
      .m_code_gnt     (code_gnt),
      .code_rdata     (32'd0),
      .dump_ack       (dump_pending),
      .dump_pending   (dump_pending),
      .dump_ie        (),
      .dump_qe        (),
      .dump_ip        (),
      .dump_qp        (),
      .dump_il        (),
      .dump_ql        (),
      .dump_tx_tick   (),
      .dump_gen       (),
      .dump_first     (),
      .init_carr      (),
      .init_code      (),
      .meas_valid     (),
      .meas_gen       (),
      .meas_chip      (),
      .meas_frac      (),
      .meas_tx_tick   (),
      .meas_carr_cyc  (),
      .meas_carr_phase(),
      .meas_txc       (),
      .running        (running),
      .waiting_host   (),
      .gen            (),
      .deadline_evt   (),
      .overrun_evt    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // code reads granted at once
  always @(posedge clk) begin
    code_gnt <= code_req && !code_gnt;
  end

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
  int checks = 0;
  int errors = 0;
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
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    start_load <= 1'b1;
    @(posedge clk);
    start_load <= 1'b0;
    for (int number = 0; number < SAMPLES + 40; number++) begin
      smp_valid <= 1'b1;
      smp_data  <= 2'($urandom());
      @(posedge clk);
      smp_valid <= 1'b0;
      repeat (SAMPLE_CLOCKS - 1) @(posedge clk);
    end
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
    $display("%0d checks, %0d errors", checks, errors);
    if (errors != 0) $fatal(1, "%0d mismatches", errors);
    $display("TEST PASSED");
    $finish;
  end

  // cycle watchdog
  initial begin
    repeat ((SAMPLES + 200) * SAMPLE_CLOCKS) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
