  logic clk = 0;
  always #5 clk = ~clk;

  logic rst_n = 1'b0;
  logic smp_valid = 1'b0;
  logic [1:0] smp_data = 2'd0;
  logic start_load = 1'b0;
  logic [NCO_W-1:0] start_carr = '0;
  logic [NCO_W-1:0] start_code = '0;
  logic [9:0] start_chip = 10'd0;
  logic [NCO_W-1:0] start_frac = '0;
  logic code_gnt = 1'b0;
  logic [31:0] code_rdata = 32'd0;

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
      .start_carr     (start_carr),
      .start_code     (start_code),
      .start_chip     (start_chip),
      .start_frac     (start_frac),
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
      .code_rdata     (code_rdata),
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

  // code ram: granted at once, word a clock after the grant
  logic [31:0] code_words[32];

  always @(posedge clk) begin
    code_gnt <= code_req && !code_gnt;
    if (code_gnt) code_rdata <= code_words[code_addr];
  end

  task automatic load_start();
    start_load <= 1'b1;
    @(posedge clk);
    start_load <= 1'b0;
  endtask

  // one sample, then idle clocks up to the next
  task automatic send_sample(input int clocks);
    smp_valid <= 1'b1;
    smp_data  <= 2'($urandom());
    @(posedge clk);
    smp_valid <= 1'b0;
    repeat (clocks - 1) @(posedge clk);
  endtask

  int checks = 0;
  int errors = 0;

  task automatic finish_test();
    $display("%0d checks, %0d errors", checks, errors);
    if (errors != 0) $fatal(1, "%0d mismatches", errors);
    $display("TEST PASSED");
    $finish;
  endtask

  // cycle watchdog
  initial begin
    repeat (WATCHDOG_CLOCKS) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end
