  import "DPI-C" function void chain_target(
    input longint boundary, input longint bias, input longint rate, input int holdover,
    input int period_ms, input int cable_ps, input int user_ps, output longint edge_tick,
    output longint correction, output int correction_ps, output real exact_ps, output int clamped);
  import "DPI-C" function void chain_disc_reset();
  import "DPI-C" function longint chain_disc_integrator();
  import "DPI-C" function int chain_disc_step(
    input longint bias, input int kp, input int ki, input int center, input int low, input int high);
  import "DPI-C" function int chain_disc_hold(input int center, input int low, input int high);
  import "DPI-C" function void chain_disc_resume(
    input longint last_bias, input int kp, input int center, input int low, input int high);
  import "DPI-C" function void chain_disc_switch(
    input longint last_bias, input int kp_old, input int kp_new, input int center, input int low,
    input int high);
  import "DPI-C" function int mw_ca_word(input int prn, input int word);

  localparam int TICKS_PER_MS = `MW_TICKS_PER_MS;
  localparam int CLOCKS_PER_SAMPLE = `MW_CLKS_PER_SAMPLE;
  localparam real TICK_NS = 1e3 / 81.84;
  localparam real TICK_PS = 1e6 / 81.84;
  localparam longint MASK48 = (64'd1 << 48) - 1;
  localparam logic [31:0] IRQ_FAULTS = (32'd1 << `MW_IRQ_CADENCE) | (32'd1 << `MW_IRQ_PPS_CLAMP) |
      (32'd1 << `MW_IRQ_PPS_LATE) | (32'd1 << `MW_IRQ_HOLDOVER) | (32'd1 << `MW_IRQ_DAC_SAT) |
      (32'd1 << `MW_IRQ_START_ERR) | (32'd1 << `MW_IRQ_DEADLINE) | (32'd1 << `MW_IRQ_LOCK_LOST) |
      (32'd1 << `MW_IRQ_OVERRUN) | (32'd1 << `MW_IRQ_RUN_ERR);

  logic clk = 0;
  always #5 clk = ~clk;

  logic        rst_n = 0;
  logic        sample_valid = 0;
  logic [ 1:0] sample_data = 0;
  wire         psel;
  wire         penable;
  wire         pwrite;
  wire  [15:0] paddr;
  wire  [31:0] pwdata;
  wire  [31:0] prdata;
  wire         pready;
  wire         pslverr;
  wire         irq;
  wire         spi_sclk;
  wire         spi_mosi;
  wire         spi_cs_n;
  wire         pps;

  mw_gpsdo_top u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_sample_valid(sample_valid),
      .s_sample_data (sample_data),
      .s_apb_psel    (psel),
      .s_apb_penable (penable),
      .s_apb_pwrite  (pwrite),
      .s_apb_paddr   (paddr),
      .s_apb_pwdata  (pwdata),
      .s_apb_prdata  (prdata),
      .s_apb_pready  (pready),
      .s_apb_pslverr (pslverr),
      .irq           (irq),
      .m_spi_sclk    (spi_sclk),
      .m_spi_mosi    (spi_mosi),
      .m_spi_cs_n    (spi_cs_n),
      .pps           (pps)
  );

  apb_master u_apb (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  longint watchdog = 64'd40_000_000;
  string scenario_name;
  string out_dir;
  int checks = 0;
  int errors = 0;
  longint cycle = 0;
  longint tick_offset = 0;
  bit ticking = 0;
  semaphore bus = new(1);
  longint write_done_tick = -1;

  // scenario settings
  int mode;
  int period_ms;
  int cable_ps;
  int user_ps;
  int width;
  int width_expected;
  int aid_gain;
  int aid_ref;
  int spi_cmd;
  int valid_epochs;

  // postings and pulses
  longint posted_edge[int];
  int posted_corr_ps[int];
  logic [31:0] posting_status;
  logic [31:0] posting_disc_status;
  int postings = 0;
  int pulses = 0;
  int pulses_truth = 0;
  bit pulse_tracking = 1;
  real pulse_err_max = 0.0;
  real corr_err_max = 0.0;
  bit clamp_allowed = 0;
  bit posted_clamp[int];

  // DAC frames and the words expected of them
  int frames = 0;
  int frame_word[$];
  longint frame_tick[$];
  int frame_skip = 0;
  int frames_checked = 0;
  int frames_compared = 0;
  int expected_word[$];
  int aid_changes = 0;

  // set by a testbench that checks the integrator against a loop model of its own
  bit own_loop_model = 0;

  function automatic longint tick_now();
    return cycle + tick_offset;
  endfunction

  function automatic real abs_real(input real value);
    return value < 0 ? -value : value;
  endfunction

  function automatic logic [15:0] window(input int ch);
    return `MW_REG_CH_BASE + 16'(ch) * `MW_REG_CH_STRIDE;
  endfunction

  task automatic fail(input string what);
    errors++;
    if (errors <= 60) $display("ERROR: cycle %0d: %s", cycle, what);
  endtask

  task automatic expect_that(input bit condition, input string what);
    checks++;
    if (!condition) fail(what);
  endtask

  // bus access; called just after a falling edge, one process at a time
  task automatic reg_write(input logic [15:0] address, input logic [31:0] data);
    logic [31:0] read_data;
    logic error;
    int waits;
    bit timed_out;
    bus.get(1);
    u_apb.transfer(1, address, data, 16, read_data, error, waits, timed_out);
    bus.put(1);
    if (timed_out || error !== 1'b0)
      $fatal(1, "write 0x%04h: pslverr %b, timed out %0d", address, error, timed_out);
  endtask

  task automatic reg_read(input logic [15:0] address, output logic [31:0] data);
    logic error;
    int waits;
    bit timed_out;
    bus.get(1);
    u_apb.transfer(0, address, 0, 16, data, error, waits, timed_out);
    bus.put(1);
    if (timed_out || error !== 1'b0)
      $fatal(1, "read 0x%04h: pslverr %b, timed out %0d", address, error, timed_out);
  endtask

  task automatic reg_read64(input logic [15:0] address, output longint value);
    logic [31:0] low;
    logic [31:0] high;
    reg_read(address, low);
    reg_read(address + 16'd4, high);
    value = {high, low};
  endtask

  task automatic wait_clocks(input int count);
    repeat (count) @(negedge clk);
  endtask

  // clock count and watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog) $fatal(1, "watchdog: %0d clocks", cycle);
  end

  // completing clock of every write
  always @(posedge clk) begin
    if (rst_n && psel && penable && pready && pwrite) write_done_tick = tick_now();
  end

  // DAC port: mode 0, 24 bits MSB first, output changes when chip select rises
  int frame_bits = 0;
  logic [23:0] frame_shift = 0;
  logic prev_sclk = 0;
  logic prev_cs_n = 1;
  always @(negedge clk) begin
    if (rst_n) begin
      if (!spi_cs_n && spi_sclk && !prev_sclk) begin
        frame_shift = {frame_shift[22:0], spi_mosi};
        frame_bits++;
      end
      if (spi_cs_n && !prev_cs_n) begin
        frames++;
        if (frame_bits != 24) fail($sformatf("SPI frame of %0d bits", frame_bits));
        if (frame_shift[23:20] != spi_cmd[3:0])
          fail($sformatf("SPI command %0h, expected %0h", frame_shift[23:20], spi_cmd[3:0]));
        if (mode == 2) fail("SPI frame in measure-only mode");
        oscillator_dac(tick_now(), int'(frame_shift[19:0]));
        frame_word.push_back(int'(frame_shift[19:0]));
        frame_tick.push_back(tick_now());
        frame_bits = 0;
      end
    end
    prev_sclk = spi_sclk;
    prev_cs_n = spi_cs_n;
  end

  // pulse pin: rises only at the posted edge tick and stays high for the active width
  logic prev_pps = 0;
  longint pps_rise_tick;
  int pps_high = 0;
  always @(negedge clk) begin
    if (rst_n && ticking) begin
      if (pps && !prev_pps) begin
        pulses++;
        pps_rise_tick = tick_now();
        pps_high = 0;
        pulse_rise(pulses, pps_rise_tick);
        if (pulse_tracking) begin
          checks++;
          if (!posted_edge.exists(pulses))
            fail($sformatf("pulse %0d at tick %0d without a posted edge", pulses, pps_rise_tick));
          else if (posted_edge[pulses] != pps_rise_tick)
            fail($sformatf("pulse %0d at tick %0d, posted edge %0d", pulses, pps_rise_tick,
                           posted_edge[pulses]));
          else check_pulse_truth(pulses);
        end
      end
      if (pps) pps_high++;
      if (!pps && prev_pps) begin
        checks++;
        if (pps_high != width_expected)
          fail($sformatf("pulse %0d high for %0d clocks, expected %0d", pulses, pps_high,
                         width_expected));
      end
    end
    prev_pps = pps;
  end

  // reset, then the tick of each clock from one read of the counter
  task automatic bring_up();
    logic [31:0] value;
    longint tick_read;
    longint read_cycle;
    repeat (20) @(negedge clk);
    rst_n = 1;
    @(negedge clk);
    reg_read(`MW_REG_ID, value);
    expect_that(value == `MW_ID_VALUE, $sformatf("ID 0x%08h", value));
    read_cycle = cycle;
    reg_read(`MW_REG_TICK_LO, value);
    tick_read = value;
    reg_read(`MW_REG_TICK_HI, value);
    tick_offset = {value[15:0], 32'(tick_read)} - read_cycle;
    ticking = 1;
  endtask

  // loop gains, pulse settings, disciplining and DAC port, in this order
  task automatic configure_loops(input logic [31:0] mode_word);
    reg_write(`MW_REG_PLL_K1, 32'(scenario_param("pll_k1")));
    reg_write(`MW_REG_PLL_K2, 32'(scenario_param("pll_k2")));
    reg_write(`MW_REG_PLL_K3, 32'(scenario_param("pll_k3")));
    reg_write(`MW_REG_FLL_K1, 32'(scenario_param("fll_k1")));
    reg_write(`MW_REG_FLL_K2, 32'(scenario_param("fll_k2")));
    reg_write(`MW_REG_DLL_K, 32'(scenario_param("dll_k")));
    reg_write(`MW_REG_LOCK_CFG, 32'(scenario_param("lock_cfg")));
    reg_write(`MW_REG_CN0_CFG, 32'(scenario_param("cn0_cfg")));
    reg_write(`MW_REG_PERIOD, 32'(period_ms));
    reg_write(`MW_REG_CABLE_PS, 32'(cable_ps));
    reg_write(`MW_REG_USER_PS, 32'(user_ps));
    reg_write(`MW_REG_WIDTH, 32'(width));
    reg_write(`MW_REG_MODE, mode_word);
    reg_write(`MW_REG_KP, 32'(scenario_param("kp")));
    reg_write(`MW_REG_KI, 32'(scenario_param("ki")));
    reg_write(`MW_REG_FILTER, 32'(scenario_param("filter")));
    reg_write(`MW_REG_AID_GAIN, 32'(aid_gain));
    reg_write(`MW_REG_AID_REF, 32'(aid_ref));
    reg_write(`MW_REG_SPI_CFG, 32'(scenario_param("spi_cfg")));
  endtask

  task automatic write_code(input int ch, input int prn);
    for (int word = 0; word < 32; word++)
      reg_write(`MW_REG_CODE_BASE + 16'(4 * (32 * ch + word)), 32'(mw_ca_word(prn, word)));
  endtask

  task automatic write_start(input int ch, input longint at, input int chip, input int fraction,
                             input longint transmit_epoch, input int carrier_word,
                             input int code_word, input logic [31:0] command = 32'd1);
    reg_write(window(ch) + `MW_CH_INIT_CARR, carrier_word);
    reg_write(window(ch) + `MW_CH_INIT_CODE, code_word);
    reg_write(window(ch) + `MW_CH_INIT_CHIP, chip);
    reg_write(window(ch) + `MW_CH_INIT_FRAC, fraction);
    reg_write(window(ch) + `MW_CH_INIT_TX_LO, transmit_epoch[31:0]);
    reg_write(window(ch) + `MW_CH_INIT_TX_HI, 32'(transmit_epoch[47:32]));
    reg_write(window(ch) + `MW_CH_INIT_START_LO, at[31:0]);
    reg_write(window(ch) + `MW_CH_INIT_START_HI, 32'(at[47:32]));
    reg_write(window(ch) + `MW_CH_CMD, command);
  endtask

  task automatic write_prediction_set(input int ch, input longint c0, input int c1, input int c2,
                                      input longint t_ref);
    reg_write(window(ch) + `MW_CH_PRED_C0_LO, c0[31:0]);
    reg_write(window(ch) + `MW_CH_PRED_C0_HI, c0[63:32]);
    reg_write(window(ch) + `MW_CH_PRED_C1, c1);
    reg_write(window(ch) + `MW_CH_PRED_C2, c2);
    reg_write(window(ch) + `MW_CH_PRED_TREF_LO, t_ref[31:0]);
    reg_write(window(ch) + `MW_CH_PRED_TREF_HI, 32'(t_ref[47:32]));
  endtask

  task automatic write_prediction(input int ch, input longint c0, input int c1, input int c2,
                                  input longint t_ref);
    write_prediction_set(ch, c0, c1, c2, t_ref);
    reg_write(window(ch) + `MW_CH_CMD, 32'd2);
  endtask

  task automatic write_schedule(input longint start);
    reg_write(`MW_REG_START_LO, start[31:0]);
    reg_write(`MW_REG_START_HI, 32'(start[47:32]));
    reg_write(`MW_REG_CTRL, 32'd1);
  endtask

  // next interrupt, its status read and cleared; every DAC frame is checked while waiting
  task automatic take_interrupts(output logic [31:0] irq_status);
    while (irq !== 1'b1) begin
      @(negedge clk);
      if (frames_checked < frame_word.size()) check_frames();
    end
    reg_read(`MW_REG_IRQ_STATUS, irq_status);
    reg_write(`MW_REG_IRQ_STATUS, irq_status);
  endtask

  task automatic check_faults(input logic [31:0] irq_status);
    logic [31:0] allowed;
    expected_faults(irq_status, allowed);
    checks++;
    if ((irq_status & IRQ_FAULTS & ~allowed) != 0)
      fail($sformatf("fault interrupt status 0x%08h", irq_status & IRQ_FAULTS & ~allowed));
  endtask

  // DAC words sent against the words of the fixed-point disciplining model
  task automatic compare_frames();
    while (frames_compared + frame_skip < frame_word.size() &&
           frames_compared < expected_word.size()) begin
      expect_that(frame_word[frames_compared+frame_skip] == expected_word[frames_compared],
                  $sformatf("frame %0d DAC word 0x%05h, expected 0x%05h",
                            frames_compared + frame_skip + 1,
                            frame_word[frames_compared+frame_skip],
                            expected_word[frames_compared]));
      frames_compared++;
    end
  endtask

  // every DAC word sent: register read-back and the aid words it gives
  task automatic check_frames();
    logic [31:0] dac_word;
    logic [31:0] carr_aid;
    logic [31:0] code_aid;
    longint product;
    longint rounded;
    longint carr;
    longint code;
    int word;
    compare_frames();
    while (frames_checked < frame_word.size()) begin
      word = frame_word[frames_checked];
      frames_checked++;
      if (frames_checked < frame_word.size()) continue;
      reg_read(`MW_REG_DAC_WORD, dac_word);
      reg_read(`MW_REG_CARR_AID, carr_aid);
      reg_read(`MW_REG_CODE_AID, code_aid);
      product = longint'(aid_gain) * longint'(word - aid_ref);
      rounded = product >= 0 ? (product + 32768) >>> 16 : -((-product + 32768) >>> 16);
      carr = rounded > 64'sh7FFF_FFFF ? 64'sh7FFF_FFFF :
             rounded < -64'sh8000_0000 ? -64'sh8000_0000 : rounded;
      code = carr >= 0 ? carr / 1540 : -((-carr + 1539) / 1540);
      $display("frame %0d: DAC word 0x%05h at tick %0d, carrier aid %0d, code aid %0d",
               frames_checked, word, frame_tick[frames_checked-1], $signed(carr_aid),
               $signed(code_aid));
      expect_that(dac_word == 32'(word),
                  $sformatf("DAC_WORD 0x%05h, frame sent 0x%05h", dac_word, word));
      expect_that(carr_aid == 32'(carr) && code_aid == 32'(code),
                  $sformatf("aid %0d/%0d for word 0x%05h, expected %0d/%0d", $signed(carr_aid),
                            $signed(code_aid), word, carr, code));
      if (carr != 0) aid_changes++;
    end
  endtask

  // one posting: edge and correction against the target recomputed from the read-back values
  task automatic handle_posting();
    logic [31:0] edge_low;
    logic [31:0] edge_high;
    logic [31:0] corr;
    longint bias;
    longint rate;
    longint integ;
    longint edge_read;
    longint edge_expected;
    longint target_boundary;
    longint correction;
    int target_period;
    int target_cable;
    int target_user;
    int corr_expected;
    int clamped;
    real exact_ps;
    real difference;
    int k;
    reg_read(`MW_REG_EDGE_LO, edge_low);
    reg_read(`MW_REG_EDGE_HI, edge_high);
    reg_read(`MW_REG_CORR_PS, corr);
    reg_read64(`MW_REG_BIAS_LO, bias);
    reg_read64(`MW_REG_RATE_LO, rate);
    reg_read(`MW_REG_STATUS, posting_status);
    reg_read(`MW_REG_DISC_STATUS, posting_disc_status);
    reg_read64(`MW_REG_INTEG_LO, integ);
    postings++;
    k = postings;
    if (mode == 0 && !own_loop_model)
      expect_that(integ == chain_disc_integrator(),
                  $sformatf("posting %0d: integrator 0x%016h, expected 0x%016h", k, integ,
                            chain_disc_integrator()));
    posting_target(k, target_boundary, target_period, target_cable, target_user);
    expect_that(int'(posting_status[17:8]) == target_period,
                $sformatf("posting %0d: active period %0d ms, expected %0d", k,
                          posting_status[17:8], target_period));
    edge_read = {16'd0, edge_high[15:0], edge_low};
    chain_target(target_boundary, bias, rate, int'(posting_disc_status[0]), target_period,
                 target_cable, target_user, edge_expected, correction, corr_expected, exact_ps,
                 clamped);
    posted_edge[k] = edge_read;
    posted_corr_ps[k] = int'($signed(corr));
    posted_clamp[k] = clamped != 0;
    difference = real'(posted_corr_ps[k]) - exact_ps;
    if (abs_real(difference) > corr_err_max) corr_err_max = abs_real(difference);
    $display("posting %0d: edge %0d corr %0d ps (exact %.4f ps), boundary %0d, bias 0x%016h rate 0x%016h",
             k, edge_read, posted_corr_ps[k], exact_ps, target_boundary, bias, rate);
    expect_that(edge_read == edge_expected,
                $sformatf("posting %0d edge %0d, expected %0d", k, edge_read, edge_expected));
    expect_that(posted_corr_ps[k] == corr_expected,
                $sformatf("posting %0d correction %0d ps, expected %0d ps", k, posted_corr_ps[k],
                          corr_expected));
    expect_that(abs_real(difference) < 1.0,
                $sformatf("posting %0d correction %0d ps against the exact %.4f ps", k,
                          posted_corr_ps[k], exact_ps));
    expect_that(clamped == 0 || clamp_allowed, $sformatf("posting %0d target clamped", k));
    expect_that(edge_read - tick_now() > 0,
                $sformatf("posting %0d read after its edge %0d", k, edge_read));
  endtask

  // last pulse's width, the counters, the DAC frames and the aid
  task automatic check_run_end();
    logic [31:0] value;
    logic [31:0] irq_status;
    logic [31:0] carr_aid;
    while (pulses < postings && cycle < watchdog) @(negedge clk);
    wait_clocks(width_expected + 2);
    check_frames();
    reg_read(`MW_REG_PPS_COUNT, value);
    expect_that(value == 32'(pulses), $sformatf("PPS_COUNT %0d, pulses seen %0d", value, pulses));
    expect_that(pulses == postings, $sformatf("%0d pulses for %0d postings", pulses, postings));
    reg_read(`MW_REG_IRQ_STATUS, irq_status);
    check_faults(irq_status);
    reg_read(`MW_REG_DISC_STATUS, value);
    reg_read(`MW_REG_CARR_AID, carr_aid);
    if (mode == 2) begin
      expect_that(frames == 0, $sformatf("%0d DAC frames in measure-only mode", frames));
      expect_that(value[4], $sformatf("DISC_STATUS 0x%08h without measure-only", value));
      expect_that(carr_aid == 0, $sformatf("carrier aid %0d in measure-only mode", carr_aid));
    end else begin
      expect_that(frames > 0, "no DAC frame in steering mode");
      // the epoch after the last one handled may have sent its word by now
      expect_that(frames_compared == expected_word.size() &&
                  frames - frame_skip <= frames_compared + 1,
                  $sformatf("%0d DAC frames for %0d valid steering epochs", frames,
                            expected_word.size()));
      expect_that(aid_changes > 0, "the aid never changed");
      expect_that(value[4:0] == 0, $sformatf("DISC_STATUS 0x%08h in steering", value));
    end
  endtask

  task automatic finish_test();
    $display("%0d checks, %0d failed", checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $fatal(1, "%0d of %0d checks failed", errors, checks);
    $finish;
  endtask
