module tb_chain;

  import "DPI-C" function int chain_load(input string path);
  import "DPI-C" function longint chain_param(input string key);
  import "DPI-C" function real chain_real(input string key);
  import "DPI-C" function int chain_sample(input longint tick);
  import "DPI-C" function void chain_dac(input longint tick, input int word);
  import "DPI-C" function real chain_bias(input longint tick);
  import "DPI-C" function real chain_freq_max();
  import "DPI-C" function real chain_delay(input longint tick);
  import "DPI-C" function void chain_init(
    input longint tick, output int chip, output int fraction, output longint transmit_epoch,
    output int carrier_word, output int code_word);
  import "DPI-C" function void chain_prediction(
    input longint t_ref, output longint c0, output int c1, output int c2);
  import "DPI-C" function real chain_true_residual(
    input longint c0, input int c1, input int c2, input longint t_ref, input longint ts);
  import "DPI-C" function void chain_target(
    input longint boundary, input longint bias, input longint rate, input int holdover,
    input int period_ms, input int cable_ps, input int user_ps, output longint edge_tick,
    output longint correction, output int correction_ps, output real exact_ps, output int clamped);
  import "DPI-C" function void chain_disc_reset();
  import "DPI-C" function longint chain_disc_integrator();
  import "DPI-C" function int chain_disc_step(
    input longint bias, input int kp, input int ki, input int center, input int low, input int high);
  import "DPI-C" function int mw_ca_word(input int prn, input int word);

`include "mw_defs.vh"

  localparam int TICKS_PER_MS = 81840;
  localparam int CLOCKS_PER_SAMPLE = 5;
  localparam real TICK_NS = 1e3 / 81.84;
  localparam real TICK_PS = 1e6 / 81.84;
  localparam longint MASK48 = (64'd1 << 48) - 1;

  // register map
  localparam logic [15:0] A_ID = 16'h0000;
  localparam logic [15:0] A_CTRL = 16'h0004;
  localparam logic [15:0] A_STATUS = 16'h0008;
  localparam logic [15:0] A_IRQ_STATUS = 16'h000C;
  localparam logic [15:0] A_IRQ_ENABLE = 16'h0010;
  localparam logic [15:0] A_TICK_LO = 16'h0018;
  localparam logic [15:0] A_TICK_HI = 16'h001C;
  localparam logic [15:0] A_PERIOD = 16'h0100;
  localparam logic [15:0] A_CABLE_PS = 16'h0104;
  localparam logic [15:0] A_USER_PS = 16'h0108;
  localparam logic [15:0] A_WIDTH = 16'h010C;
  localparam logic [15:0] A_START_LO = 16'h0118;
  localparam logic [15:0] A_START_HI = 16'h011C;
  localparam logic [15:0] A_CORR_PS = 16'h0120;
  localparam logic [15:0] A_EDGE_LO = 16'h0124;
  localparam logic [15:0] A_EDGE_HI = 16'h0128;
  localparam logic [15:0] A_PPS_COUNT = 16'h012C;
  localparam logic [15:0] A_TB_STATUS = 16'h0134;
  localparam logic [15:0] A_MODE = 16'h0200;
  localparam logic [15:0] A_KP = 16'h0204;
  localparam logic [15:0] A_KI = 16'h0208;
  localparam logic [15:0] A_FILTER = 16'h020C;
  localparam logic [15:0] A_AID_GAIN = 16'h0228;
  localparam logic [15:0] A_AID_REF = 16'h022C;
  localparam logic [15:0] A_SPI_CFG = 16'h0234;
  localparam logic [15:0] A_DAC_WORD = 16'h0238;
  localparam logic [15:0] A_DISC_STATUS = 16'h023C;
  localparam logic [15:0] A_INTEG_LO = 16'h0240;
  localparam logic [15:0] A_RATE_LO = 16'h0258;
  localparam logic [15:0] A_RATE_HI = 16'h025C;
  localparam logic [15:0] A_CARR_AID = 16'h0260;
  localparam logic [15:0] A_CODE_AID = 16'h0264;
  localparam logic [15:0] A_RAW_BIAS_LO = 16'h0308;
  localparam logic [15:0] A_RAW_BIAS_HI = 16'h030C;
  localparam logic [15:0] A_BIAS_LO = 16'h0310;
  localparam logic [15:0] A_BIAS_HI = 16'h0314;
  localparam logic [15:0] A_TOFFS_LO = 16'h0318;
  localparam logic [15:0] A_TOFFS_HI = 16'h031C;
  localparam logic [15:0] A_SOL_STATUS = 16'h0320;
  localparam logic [15:0] A_SOL_TICK_LO = 16'h0324;
  localparam logic [15:0] A_SOL_TICK_HI = 16'h0328;
  localparam logic [15:0] A_SOL_COUNT = 16'h032C;
  localparam logic [15:0] A_PLL_K1 = 16'h0400;
  localparam logic [15:0] A_PLL_K2 = 16'h0404;
  localparam logic [15:0] A_PLL_K3 = 16'h0408;
  localparam logic [15:0] A_FLL_K1 = 16'h040C;
  localparam logic [15:0] A_FLL_K2 = 16'h0410;
  localparam logic [15:0] A_DLL_K = 16'h0414;
  localparam logic [15:0] A_LOCK_CFG = 16'h0418;
  localparam logic [15:0] A_CN0_CFG = 16'h041C;
  localparam logic [15:0] A_NAV_RAW = 16'h0420;
  localparam logic [15:0] A_FIFO_DATA = 16'h0600;
  localparam logic [15:0] A_FIFO_LEVEL = 16'h0604;
  localparam logic [15:0] A_FIFO_DROPS = 16'h0608;
  localparam logic [15:0] A_CODE_RAM = 16'h4000;

  // channel window offsets
  localparam logic [15:0] W_CTRL = 16'h00;
  localparam logic [15:0] W_CMD = 16'h04;
  localparam logic [15:0] W_INIT_CARR = 16'h08;
  localparam logic [15:0] W_INIT_CODE = 16'h0C;
  localparam logic [15:0] W_INIT_CHIP = 16'h10;
  localparam logic [15:0] W_INIT_FRAC = 16'h14;
  localparam logic [15:0] W_INIT_TX_LO = 16'h18;
  localparam logic [15:0] W_INIT_TX_HI = 16'h1C;
  localparam logic [15:0] W_INIT_START_LO = 16'h20;
  localparam logic [15:0] W_INIT_START_HI = 16'h24;
  localparam logic [15:0] W_STATUS = 16'h28;
  localparam logic [15:0] W_CN0 = 16'h2C;
  localparam logic [15:0] W_PRED_C0_LO = 16'h30;
  localparam logic [15:0] W_PRED_C0_HI = 16'h34;
  localparam logic [15:0] W_PRED_C1 = 16'h38;
  localparam logic [15:0] W_PRED_C2 = 16'h3C;
  localparam logic [15:0] W_PRED_TREF_LO = 16'h40;
  localparam logic [15:0] W_PRED_TREF_HI = 16'h44;
  localparam logic [15:0] W_RESID_LO = 16'h4C;
  localparam logic [15:0] W_RESID_HI = 16'h50;
  localparam logic [15:0] W_RESID_STATUS = 16'h54;
  localparam logic [15:0] W_TXCORR = 16'h58;

  // interrupt bits
  localparam int IRQ_CADENCE = 0;
  localparam int IRQ_PPS_POSTED = 1;
  localparam int IRQ_PPS_CLAMP = 2;
  localparam int IRQ_PPS_LATE = 3;
  localparam int IRQ_EPOCH = 4;
  localparam int IRQ_FIFO_DROP = 7;
  localparam int IRQ_HOLDOVER = 5;
  localparam int IRQ_DAC_SAT = 6;
  localparam int IRQ_START_ERR = 9;
  localparam int IRQ_DEADLINE = 10;
  localparam int IRQ_LOCK_LOST = 11;
  localparam int IRQ_OVERRUN = 12;
  localparam int IRQ_RUN_ERR = 16;

  // dump FIFO and raw records
  localparam int FIFO_WORDS = 256;
  localparam int RAW_WORDS = 8;
  localparam int NAV_WORDS = 4;
  localparam int TYPE_NAV = 1;
  localparam int TYPE_RAW = 2;
  localparam logic [31:0] IRQ_FAULTS = (32'd1 << IRQ_CADENCE) | (32'd1 << IRQ_PPS_CLAMP) |
      (32'd1 << IRQ_PPS_LATE) | (32'd1 << IRQ_HOLDOVER) | (32'd1 << IRQ_DAC_SAT) |
      (32'd1 << IRQ_START_ERR) | (32'd1 << IRQ_DEADLINE) | (32'd1 << IRQ_LOCK_LOST) |
      (32'd1 << IRQ_OVERRUN) | (32'd1 << IRQ_RUN_ERR);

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

  // scenario
  int channel;
  int prn;
  int mode;
  int period_ms;
  int cable_ps;
  int user_ps;
  int width;
  int aid_gain;
  int aid_ref;
  int spi_cmd;
  int valid_epochs;
  int fifo_fill_ms;
  real bias_tol_ns;
  real pulse_tol_ns;
  longint period_ticks;
  logic [15:0] window;

  // results
  longint start_tick;
  longint t_ref;
  longint pred_c0;
  int pred_c1;
  int pred_c2;
  bit pred_committed = 0;
  int first_valid_epoch = -1;
  bit epoch_valid[int];
  longint posted_edge[int];
  int posted_corr_ps[int];
  int postings = 0;
  int pulses = 0;
  int pulses_truth = 0;
  int epochs_checked = 0;
  real bias_err_max = 0.0;
  real bias_err_sum2 = 0.0;
  real pulse_err_max = 0.0;
  real corr_err_max = 0.0;
  real lock_ms = 0.0;
  longint start_cycle;
  real bias_err_sum = 0.0;
  int aid_changes = 0;
  int frames_checked = 0;
  int frames_compared = 0;
  int expected_word[$];

  // cold start
  bit cold = 0;
  bit pulse_tracking = 1;
  int frame_skip = 0;
  int first_valid_k = 1;
  int last_epoch_k = 0;
  int commit_k = 1;
  bit acq_recording = 0;
  longint acq_first_tick;
  byte acq_samples[$];
  int acq_searches = 0;
  longint acq_start_offset = -1;
  longint acq_span = -1;
  real handover_error_ns = 0.0;
  longint handover_tick = 0;

  function automatic longint tick_now();
    return cycle + tick_offset;
  endfunction

  function automatic longint boundary(input int k);
    return (start_tick + longint'(k) * period_ticks) & MASK48;
  endfunction

  task automatic fail(input string what);
    errors++;
    if (errors <= 40) $display("ERROR: cycle %0d: %s", cycle, what);
  endtask

  task automatic expect_that(input bit condition, input string what);
    checks++;
    if (!condition) fail(what);
  endtask

  // bus access; called just after a falling edge
  task automatic reg_write(input logic [15:0] address, input logic [31:0] data);
    logic [31:0] read_data;
    logic error;
    int waits;
    bit timed_out;
    u_apb.transfer(1, address, data, 16, read_data, error, waits, timed_out);
    if (timed_out || error !== 1'b0)
      $fatal(1, "write 0x%04h: pslverr %b, timed out %0d", address, error, timed_out);
  endtask

  task automatic reg_read(input logic [15:0] address, output logic [31:0] data);
    logic error;
    int waits;
    bit timed_out;
    u_apb.transfer(0, address, 0, 16, data, error, waits, timed_out);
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

  // samples on ticks that are multiples of five, from the signal and oscillator model
  always @(negedge clk) begin
    longint next_tick;
    if (ticking) begin
      next_tick = cycle + 1 + tick_offset;
      if (next_tick % CLOCKS_PER_SAMPLE == 0) begin
        sample_valid = 1;
        sample_data = chain_sample(next_tick)[1:0];
        if (acq_recording) begin
          if (acq_samples.size() == 0) acq_first_tick = next_tick;
          acq_samples.push_back(byte'(sample_data));
        end
      end else begin
        sample_valid = 0;
      end
    end
  end

  // DAC port: mode 0, 24 bits MSB first, output changes when chip select rises
  int frame_bits = 0;
  logic [23:0] frame_shift = 0;
  int frames = 0;
  int frame_word[$];
  longint frame_tick[$];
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
        chain_dac(tick_now(), int'(frame_shift[19:0]));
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
  int width_expected;
  always @(negedge clk) begin
    if (rst_n && ticking) begin
      if (pps && !prev_pps) begin
        pulses++;
        pps_rise_tick = tick_now();
        pps_high = 0;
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

  // pulse time against the true boundary with the user offset; the cable delay is in the bias
  task automatic check_pulse_truth(input int k);
    real true_time;
    real error_ns;
    if (!epoch_valid.exists(k - 1) || !epoch_valid[k-1]) return;

    // the bias tolerance, plus the bias rate over a period taken as wrong by up to twice the
    // largest true rate, plus 1 ns for the noise of the filtered rate
    pulse_tol_ns = epoch_tolerance(posted_edge[k]) + 1.0 +
        2.0 * chain_freq_max() * real'(period_ticks) * TICK_NS;
    true_time = real'(posted_edge[k]) + real'(posted_corr_ps[k]) / TICK_PS -
        chain_bias(posted_edge[k]);
    error_ns = (true_time - real'(boundary(k)) - real'(user_ps) / TICK_PS) * TICK_NS;
    pulses_truth++;
    if ((error_ns < 0 ? -error_ns : error_ns) > pulse_err_max)
      pulse_err_max = error_ns < 0 ? -error_ns : error_ns;
    $display("pulse %0d: edge %0d corr %0d ps, error against truth %.3f ns", k, posted_edge[k],
             posted_corr_ps[k], error_ns);
    checks++;
    if ((error_ns < 0 ? -error_ns : error_ns) > pulse_tol_ns)
      fail($sformatf("pulse %0d off truth by %.3f ns, tolerance %.3f ns", k, error_ns,
                     pulse_tol_ns));
  endtask

  // after a cold start the code loop still holds part of the handover's code phase error, which
  // a first-order loop of bandwidth B takes out as exp(-4 B t)
  function automatic real epoch_tolerance(input longint at);
    real elapsed_s;
    if (!cold) return bias_tol_ns;
    elapsed_s = real'(at - handover_tick) * TICK_NS * 1e-9;
    return bias_tol_ns + handover_error_ns * $exp(-4.0 * chain_real("dll_bandwidth_hz") * elapsed_s);
  endfunction

  task automatic load_scenario();
    if (!$value$plusargs("scenario=%s", scenario_name)) $fatal(1, "no +scenario= given");
    if (!$value$plusargs("out=%s", out_dir)) $fatal(1, "no +out= given");
    if (chain_load($sformatf("%s/chain_%s.txt", out_dir, scenario_name)) != 0)
      $fatal(1, "cannot read %s/chain_%s.txt", out_dir, scenario_name);
    cold = $test$plusargs("cold");
    channel = int'(chain_param("channel"));
    prn = int'(chain_param("prn"));
    mode = int'(chain_param("mode"));
    period_ms = int'(chain_param("period_ms"));
    cable_ps = int'(chain_param("cable_ps"));
    user_ps = int'(chain_param("user_ps"));
    width = int'(chain_param("width"));
    aid_gain = int'(chain_param("aid_gain"));
    aid_ref = int'(chain_param("aid_ref"));
    spi_cmd = int'(chain_param("spi_cfg")) >> 8;
    valid_epochs = int'(chain_param("valid_epochs"));
    bias_tol_ns = chain_real("bias_tol_ns");
    watchdog = chain_param("watchdog_clocks");
    fifo_fill_ms = int'(chain_param("fifo_fill_ms"));
    period_ticks = longint'(period_ms) * TICKS_PER_MS;
    window = 16'h1000 + 16'(channel) * 16'h0100;
    width_expected = width == 0 ? 1 : width;
    if (width_expected > 40920 * period_ms) width_expected = 40920 * period_ms;
  endtask

  task automatic configure();
    reg_write(A_PLL_K1, 32'(chain_param("pll_k1")));
    reg_write(A_PLL_K2, 32'(chain_param("pll_k2")));
    reg_write(A_PLL_K3, 32'(chain_param("pll_k3")));
    reg_write(A_FLL_K1, 32'(chain_param("fll_k1")));
    reg_write(A_FLL_K2, 32'(chain_param("fll_k2")));
    reg_write(A_DLL_K, 32'(chain_param("dll_k")));
    reg_write(A_LOCK_CFG, 32'(chain_param("lock_cfg")));
    reg_write(A_CN0_CFG, 32'(chain_param("cn0_cfg")));
    reg_write(A_PERIOD, 32'(period_ms));
    reg_write(A_CABLE_PS, 32'(cable_ps));
    reg_write(A_USER_PS, 32'(user_ps));
    reg_write(A_WIDTH, 32'(width));
    // a cold start waits for the handover in holdover, which sends the centre word every epoch
    reg_write(A_MODE, cold ? 32'd1 : 32'(mode));
    reg_write(A_KP, 32'(chain_param("kp")));
    reg_write(A_KI, 32'(chain_param("ki")));
    reg_write(A_FILTER, 32'(chain_param("filter")));
    reg_write(A_AID_GAIN, 32'(aid_gain));
    reg_write(A_AID_REF, 32'(aid_ref));
    reg_write(A_SPI_CFG, 32'(chain_param("spi_cfg")));
    reg_write(A_IRQ_ENABLE, (32'd1 << IRQ_PPS_POSTED) | (32'd1 << IRQ_EPOCH));
    for (int word = 0; word < 32; word++)
      reg_write(A_CODE_RAM + 16'(4 * (32 * channel + word)), 32'(mw_ca_word(prn, word)));
    if (!cold) reg_write(window + W_CTRL, 32'd1);
  endtask

  // warm start from the truth at a sample tick a little ahead
  task automatic warm_start();
    longint at;
    int chip;
    int fraction;
    longint transmit_epoch;
    int carrier_word;
    int code_word;
    at = ((tick_now() + 2000) / CLOCKS_PER_SAMPLE) * CLOCKS_PER_SAMPLE;
    chain_init(at, chip, fraction, transmit_epoch, carrier_word, code_word);
    $display("warm start at tick %0d: chip %0d fraction 0x%08h tx %0d carrier 0x%08h code 0x%08h",
             at, chip, fraction, transmit_epoch, carrier_word, code_word);
    reg_write(window + W_INIT_CARR, carrier_word);
    reg_write(window + W_INIT_CODE, code_word);
    reg_write(window + W_INIT_CHIP, chip);
    reg_write(window + W_INIT_FRAC, fraction);
    reg_write(window + W_INIT_TX_LO, transmit_epoch[31:0]);
    reg_write(window + W_INIT_TX_HI, 32'(transmit_epoch[47:32]));
    reg_write(window + W_INIT_START_LO, at[31:0]);
    reg_write(window + W_INIT_START_HI, 32'(at[47:32]));
    reg_write(window + W_CMD, 32'd1);
    start_cycle = cycle;
  endtask

  task automatic wait_lock();
    logic [31:0] status;
    longint started = start_cycle;
    longint limit = longint'(chain_param("lock_timeout_ms")) * TICKS_PER_MS;
    forever begin
      wait_clocks(TICKS_PER_MS / 10);
      reg_read(window + W_STATUS, status);
      if (status[1]) break;
      if (cycle - started > limit) begin
        expect_that(0, $sformatf("no phase lock within %0d ms (status 0x%08h)",
                                 chain_param("lock_timeout_ms"), status));
        $fatal(1, "no lock");
      end
    end
    lock_ms = real'(cycle - started) / TICKS_PER_MS;
    expect_that(status[0], "channel not running at lock");
    $display("phase lock after %.1f ms, channel status 0x%08h", lock_ms, status);

    // the FIFO fill runs while the code loop settles
    if (fifo_fill_ms > 0) fill_fifo();

    // the code loop starts exactly on the signal and needs a few tenths of a second to settle
    while (cycle - started < longint'(chain_param("settle_ms")) * TICKS_PER_MS) begin
      wait_clocks(1000);
      if (cold) begin
        reg_read(window + W_STATUS, status);
        expect_that(status[1], $sformatf("phase lock lost %.1f ms after the start (status 0x%08h)",
                                         real'(cycle - started) / TICKS_PER_MS, status));
      end
    end
  endtask

  // schedule, then the prediction once an epoch has been solved without one
  task automatic start_schedule();
    start_tick = (tick_now() + 2 * TICKS_PER_MS) & MASK48;
    reg_write(A_START_LO, start_tick[31:0]);
    reg_write(A_START_HI, 32'(start_tick[47:32]));
    reg_write(A_CTRL, 32'd1);
  endtask

  task automatic commit_prediction();
    t_ref = boundary(commit_k);
    chain_prediction(t_ref, pred_c0, pred_c1, pred_c2);
    reg_write(window + W_PRED_C0_LO, pred_c0[31:0]);
    reg_write(window + W_PRED_C0_HI, pred_c0[63:32]);
    reg_write(window + W_PRED_C1, pred_c1);
    reg_write(window + W_PRED_C2, pred_c2);
    reg_write(window + W_PRED_TREF_LO, t_ref[31:0]);
    reg_write(window + W_PRED_TREF_HI, 32'(t_ref[47:32]));
    reg_write(window + W_CMD, 32'd2);
    pred_committed = 1;
  endtask

  // one solved epoch: validity, epoch tick, and the bias against the oscillator's true bias
  task automatic handle_epoch();
    logic [31:0] count;
    logic [31:0] status;
    logic [31:0] resid_status;
    longint sol_tick;
    longint bias;
    longint raw_bias;
    longint toffs;
    longint resid;
    longint expected_tick;
    int k;
    real truth;
    real error_ns;
    reg_read(A_SOL_COUNT, count);
    k = int'(count) - 1;
    last_epoch_k = k;
    reg_read(A_SOL_STATUS, status);
    reg_read64(A_SOL_TICK_LO, sol_tick);
    reg_read64(A_BIAS_LO, bias);
    reg_read64(A_RAW_BIAS_LO, raw_bias);
    reg_read64(A_TOFFS_LO, toffs);
    reg_read64(window + W_RESID_LO, resid);
    reg_read(window + W_RESID_STATUS, resid_status);
    expected_tick = ((boundary(k) + CLOCKS_PER_SAMPLE - 1) / CLOCKS_PER_SAMPLE) * CLOCKS_PER_SAMPLE;
    expect_that(sol_tick == expected_tick,
                $sformatf("epoch %0d tick %0d, expected %0d", k, sol_tick, expected_tick));
    epoch_valid[k] = status[24];
    if (k < first_valid_k) begin
      expect_that(!status[24], $sformatf("epoch %0d valid without a committed prediction", k));
      return;
    end
    expect_that(status[24], $sformatf("epoch %0d not valid (SOL_STATUS 0x%08h)", k, status));
    expect_that(status[19:16] == 1 && status[11:0] == 12'(1 << channel),
                $sformatf("epoch %0d used set 0x%08h", k, status));
    expect_that(resid_status[1:0] == 2'b11,
                $sformatf("epoch %0d residual status 0x%08h", k, resid_status));
    expect_that(toffs == 0 && raw_bias == bias && resid == bias,
                $sformatf("epoch %0d: one satellite gives bias %0h raw %0h residual %0h offset %0h",
                          k, bias, raw_bias, resid, toffs));
    truth = chain_true_residual(pred_c0, pred_c1, pred_c2, t_ref, sol_tick);
    error_ns = (real'(bias) / 4294967296.0 - truth) * TICK_NS;
    epochs_checked++;
    bias_err_sum += error_ns;
    bias_err_sum2 += error_ns * error_ns;
    if ((error_ns < 0 ? -error_ns : error_ns) > bias_err_max)
      bias_err_max = error_ns < 0 ? -error_ns : error_ns;
    $display("epoch %0d: tick %0d bias %.4f ticks, true %.4f ticks (clock %.3f ns), error %.3f ns",
             k, sol_tick, real'(bias) / 4294967296.0, truth, chain_bias(sol_tick) * TICK_NS,
             error_ns);
    expect_that((error_ns < 0 ? -error_ns : error_ns) <= epoch_tolerance(sol_tick),
                $sformatf("epoch %0d bias off truth by %.3f ns, tolerance %.3f ns", k, error_ns,
                          epoch_tolerance(sol_tick)));

    // DAC word of this epoch from the read-back bias and the reference integrator
    if (mode == 0) begin
      expected_word.push_back(chain_disc_step(bias, int'(chain_param("kp")),
                                              int'(chain_param("ki")), 'h80000, 0, 'hFFFFF));
      compare_frames();
    end
  endtask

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

  // one posting: edge and correction against the target recomputed from the read-back values
  task automatic handle_posting();
    logic [31:0] edge_low;
    logic [31:0] edge_high;
    logic [31:0] corr;
    logic [31:0] status;
    logic [31:0] disc_status;
    longint bias;
    longint rate;
    longint integ;
    longint edge_read;
    longint edge_expected;
    longint correction;
    int corr_expected;
    int clamped;
    int active_period;
    real exact_ps;
    real difference;
    int k;
    reg_read(A_EDGE_LO, edge_low);
    reg_read(A_EDGE_HI, edge_high);
    reg_read(A_CORR_PS, corr);
    reg_read64(A_BIAS_LO, bias);
    reg_read64(A_RATE_LO, rate);
    reg_read(A_STATUS, status);
    reg_read(A_DISC_STATUS, disc_status);
    reg_read64(A_INTEG_LO, integ);
    postings++;
    if (mode == 0)
      expect_that(integ == chain_disc_integrator(),
                  $sformatf("posting %0d: integrator 0x%016h, expected 0x%016h", postings, integ,
                            chain_disc_integrator()));
    k = postings;
    active_period = int'(status[17:8]);
    expect_that(active_period == period_ms,
                $sformatf("active period %0d ms, expected %0d", active_period, period_ms));
    edge_read = {16'd0, edge_high[15:0], edge_low};
    chain_target(boundary(k), bias, rate, int'(disc_status[0]), active_period, cable_ps, user_ps,
                 edge_expected, correction, corr_expected, exact_ps, clamped);
    posted_edge[k] = edge_read;
    posted_corr_ps[k] = int'($signed(corr));
    difference = real'(posted_corr_ps[k]) - exact_ps;
    if ((difference < 0 ? -difference : difference) > corr_err_max)
      corr_err_max = difference < 0 ? -difference : difference;
    $display("posting %0d: edge %0d corr %0d ps (exact %.4f ps), bias 0x%016h rate 0x%016h", k,
             edge_read, posted_corr_ps[k], exact_ps, bias, rate);
    expect_that(edge_read == edge_expected,
                $sformatf("posting %0d edge %0d, expected %0d", k, edge_read, edge_expected));
    expect_that(posted_corr_ps[k] == corr_expected,
                $sformatf("posting %0d correction %0d ps, expected %0d ps", k, posted_corr_ps[k],
                          corr_expected));
    expect_that((difference < 0 ? -difference : difference) < 1.0,
                $sformatf("posting %0d correction %0d ps against the exact %.4f ps", k,
                          posted_corr_ps[k], exact_ps));
    expect_that(clamped == 0, $sformatf("posting %0d target clamped", k));
    expect_that(edge_read - tick_now() > 0,
                $sformatf("posting %0d read after its edge %0d", k, edge_read));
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
      reg_read(A_DAC_WORD, dac_word);
      reg_read(A_CARR_AID, carr_aid);
      reg_read(A_CODE_AID, code_aid);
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

  task automatic check_faults(input logic [31:0] irq_status);
    checks++;
    if ((irq_status & IRQ_FAULTS) != 0)
      fail($sformatf("fault interrupt status 0x%08h", irq_status & IRQ_FAULTS));
  endtask

  // code period of the signal seen at a tick, and the position within it, from the truth
  function automatic longint code_period(input longint tick);
    real transmit;
    transmit = real'(tick) - chain_delay(tick);
    return longint'($floor(transmit / real'(TICKS_PER_MS)));
  endfunction

  function automatic real code_within(input longint tick);
    real transmit;
    transmit = real'(tick) - chain_delay(tick);
    return transmit - $floor(transmit / real'(TICKS_PER_MS)) * real'(TICKS_PER_MS);
  endfunction

  // half a period from every code epoch, so no dump or record is in flight
  task automatic wait_mid_period();
    int delay_ticks;
    delay_ticks = int'(real'(TICKS_PER_MS / 2) - code_within(tick_now()));
    if (delay_ticks < 1000) delay_ticks += TICKS_PER_MS;
    wait_clocks(delay_ticks);
  endtask

  task automatic drain_fifo(output logic [31:0] words[$]);
    logic [31:0] level;
    logic [31:0] word;
    words.delete();
    reg_read(A_FIFO_LEVEL, level);
    repeat (int'(level)) begin
      reg_read(A_FIFO_DATA, word);
      words.push_back(word);
    end
  endtask

  // whole records of the tracked channel; raw ones also carry consecutive transmit epochs
  task automatic check_records(input logic [31:0] words[$], input int record_type,
                               input logic [3:0] generation, input longint first_tx,
                               output int records);
    int index = 0;
    int length;
    int kind;
    longint tx;
    longint tx_expected;
    int prompt_i;
    int prompt_q;
    records = 0;
    while (index < words.size()) begin
      kind = int'(words[index][31:28]);
      length = int'(words[index][19:16]);
      checks++;
      if (words[index] == 0 || words[index][27:24] != 4'(channel) ||
          words[index][23:20] != generation ||
          !(kind == TYPE_RAW && length == RAW_WORDS || kind == TYPE_NAV && length == NAV_WORDS) ||
          record_type != 0 && kind != record_type) begin
        fail($sformatf("word %0d: record header 0x%08h, expected type %0d channel %0d generation %0d",
                       index, words[index], record_type, channel, generation));
        return;
      end
      if (index + length > words.size()) begin
        fail($sformatf("word %0d: record of %0d words cut off at %0d words", index, length,
                       words.size()));
        return;
      end
      tx = {words[index][15:0], words[index+1]};
      if (kind == TYPE_RAW) begin
        tx_expected = (first_tx + longint'(records) * TICKS_PER_MS) & MASK48;
        expect_that(tx == tx_expected,
                    $sformatf("raw record %0d transmit epoch %0d, expected %0d", records, tx,
                              tx_expected));
        for (int word = 2; word < RAW_WORDS; word++)
          expect_that($signed(words[index+word]) >= -131072 && $signed(words[index+word]) < 131072,
                      $sformatf("raw record %0d word %0d 0x%08h is not an 18-bit sum", records,
                                word, words[index+word]));
        prompt_i = $signed(words[index+4]);
        prompt_q = $signed(words[index+5]);
        expect_that((prompt_i < 0 ? -prompt_i : prompt_i) > (prompt_q < 0 ? -prompt_q : prompt_q),
                    $sformatf("raw record %0d of a locked channel: IP %0d QP %0d", records,
                              prompt_i, prompt_q));
      end
      index += length;
      records++;
    end
  endtask

  // raw records with no host reads until the FIFO is full and drops them
  task automatic fill_fifo();
    logic [31:0] status;
    logic [31:0] level;
    logic [31:0] drops;
    logic [31:0] irq_status;
    logic [31:0] words[$];
    logic [3:0] generation;
    longint first_period;
    longint periods;
    int records = 0;
    int records_read;
    int level_expected = 0;
    int drops_expected = 0;

    reg_read(window + W_STATUS, status);
    generation = status[7:4];
    wait_mid_period();
    reg_read(A_FIFO_DROPS, drops);
    reg_read(A_IRQ_STATUS, irq_status);
    expect_that(drops == 0 && !irq_status[IRQ_FIFO_DROP],
                $sformatf("FIFO_DROPS %0d, IRQ_STATUS 0x%08h before the FIFO filled", drops,
                          irq_status));

    // navigation-bit records pushed so far leave before the raw ones start
    reg_write(A_NAV_RAW, 32'd1 << channel);
    first_period = code_period(tick_now());
    drain_fifo(words);
    check_records(words, TYPE_NAV, generation, 0, records_read);
    reg_read(A_FIFO_LEVEL, level);
    expect_that(level == 0, $sformatf("FIFO_LEVEL %0d after the drain", level));
    expect_that(code_period(tick_now()) == first_period, "drain ran past a code epoch");
    $display("fifo: raw records from code period %0d, %0d navigation-bit records drained first",
             first_period, records_read);

    // each code epoch pushes one 8-word record, accepted whole while 8 words are free
    repeat (fifo_fill_ms) begin
      wait_mid_period();
      periods = code_period(tick_now()) - first_period;
      while (records < periods) begin
        records++;
        if (FIFO_WORDS - level_expected >= RAW_WORDS) level_expected += RAW_WORDS;
        else drops_expected++;
      end
      reg_read(A_FIFO_LEVEL, level);
      reg_read(A_FIFO_DROPS, drops);
      reg_read(A_IRQ_STATUS, irq_status);
      expect_that(level == level_expected,
                  $sformatf("FIFO_LEVEL %0d after %0d raw records, expected %0d", level, records,
                            level_expected));
      expect_that(drops == drops_expected,
                  $sformatf("FIFO_DROPS %0d after %0d raw records, expected %0d", drops, records,
                            drops_expected));
      expect_that(irq_status[IRQ_FIFO_DROP] == (drops_expected > 0),
                  $sformatf("IRQ_STATUS 0x%08h after %0d raw records, %0d dropped", irq_status,
                            records, drops_expected));
    end
    expect_that(level_expected == FIFO_WORDS && drops_expected > 0,
                $sformatf("%0d ms of raw records do not overfill the FIFO", fifo_fill_ms));
    $display("fifo: %0d raw records, level %0d, %0d dropped", records, level, drops);

    // drain with raw records off; the oldest records are the ones kept
    reg_write(A_NAV_RAW, 32'd0);
    drain_fifo(words);
    expect_that(words.size() == level_expected,
                $sformatf("%0d words drained, expected %0d", words.size(), level_expected));
    check_records(words, TYPE_RAW, generation, (first_period * TICKS_PER_MS) & MASK48,
                  records_read);
    reg_read(A_FIFO_LEVEL, level);
    expect_that(level == 0, $sformatf("FIFO_LEVEL %0d after draining the full FIFO", level));
    reg_read(A_FIFO_DATA, status);
    expect_that(status == 0, $sformatf("empty FIFO reads 0x%08h", status));
    reg_write(A_IRQ_STATUS, 32'd1 << IRQ_FIFO_DROP);
    reg_read(A_IRQ_STATUS, irq_status);
    expect_that(!irq_status[IRQ_FIFO_DROP],
                $sformatf("IRQ_STATUS 0x%08h after clearing FIFO_DROP", irq_status));
    $display("fifo: %0d whole raw records drained, %0d words", records_read, words.size());
  endtask

  // acquisition: one search through the registers, checked against the reference model
  longint acq_result[string];
  longint acq_expect[string];
  longint acq_capture_tick[$];
  string acq_capture_kind[$];
  int acq_carr_aid;
  int acq_code_aid;
  bit acq_target_off = 0;

  task automatic acq_configure();
    reg_write(`MW_REG_ACQ_CFG, 32'(channel) | (32'(chain_param("acq_scale")) << `MW_ACQ_CFG_SCALE_LSB) |
              (32'(chain_param("acq_attempts")) << `MW_ACQ_CFG_ATTEMPTS_LSB) |
              (32'd1 << `MW_ACQ_CFG_HANDOVER));
    reg_write(`MW_REG_ACQ_IF, 32'(chain_param("acq_if")));
    reg_write(`MW_REG_ACQ_DOPP, 32'(chain_param("acq_dopp")));
    reg_write(`MW_REG_ACQ_RATIO, 32'(chain_param("acq_ratio")));
    reg_write(`MW_REG_ACQ_DWELL, 32'(chain_param("acq_dwell")));
  endtask

  task automatic acq_read_results();
    logic [31:0] value;
    longint wide;
    reg_read(`MW_REG_ACQ_STATUS, value);
    acq_result["status"] = value;
    reg_read(`MW_REG_ACQ_PEAK, value);
    acq_result["peak"] = value;
    reg_read(`MW_REG_ACQ_SECOND, value);
    acq_result["second"] = value;
    reg_read(`MW_REG_ACQ_CELL, value);
    acq_result["cell"] = value;
    reg_read64(`MW_REG_ACQ_NOISE_LO, wide);
    acq_result["noise"] = wide;
    reg_read(`MW_REG_ACQ_DWELL_PEAK, value);
    acq_result["dwell_peak"] = value;
    reg_read(`MW_REG_ACQ_DWELL_CELL, value);
    acq_result["dwell_cell"] = value;
    reg_read64(`MW_REG_ACQ_CAPT_LO, wide);
    acq_result["capt"] = wide;
    reg_read(`MW_REG_ACQ_HO_CARR, value);
    acq_result["ho_carr"] = value;
    reg_read(`MW_REG_ACQ_HO_CODE, value);
    acq_result["ho_code"] = value;
    reg_read(`MW_REG_ACQ_HO_CHIP, value);
    acq_result["ho_chip"] = value;
    reg_read(`MW_REG_ACQ_HO_FRAC, value);
    acq_result["ho_frac"] = value;
    reg_read64(`MW_REG_ACQ_HO_START_LO, wide);
    acq_result["ho_start"] = wide;
    reg_read64(`MW_REG_ACQ_HO_TX_LO, wide);
    acq_result["ho_tx"] = wide;
    reg_read(`MW_REG_ACQ_CLOCKS, value);
    acq_result["clocks"] = value;
  endtask

  // samples fed since the start command, the capture ticks seen and the configuration, for the model
  task automatic acq_write_capture(input string path);
    int fd;
    string line;
    fd = $fopen(path, "w");
    if (fd == 0) $fatal(1, "cannot write %s", path);
    $fdisplay(fd, "prn %0d", prn);
    $fdisplay(fd, "groups %0d", `MW_ACQ_GROUPS);
    $fdisplay(fd, "bins %0d", `MW_ACQ_BINS);
    $fdisplay(fd, "ms %0d", `MW_ACQ_MS);
    $fdisplay(fd, "channel %0d", channel);
    $fdisplay(fd, "scale %0d", chain_param("acq_scale"));
    $fdisplay(fd, "attempts %0d", chain_param("acq_attempts"));
    $fdisplay(fd, "handover 1");
    $fdisplay(fd, "touched %0d", acq_target_off);
    $fdisplay(fd, "if_word %0d", chain_param("acq_if"));
    $fdisplay(fd, "dopp %0d", chain_param("acq_dopp"));
    $fdisplay(fd, "ratio %0d", chain_param("acq_ratio"));
    $fdisplay(fd, "dwell %0d", chain_param("acq_dwell"));
    $fdisplay(fd, "carr_aid %0d", acq_carr_aid);
    $fdisplay(fd, "code_aid %0d", acq_code_aid);
    $fdisplay(fd, "first_tick %0d", acq_first_tick);
    foreach (acq_capture_tick[index])
      $fdisplay(fd, "capture_%0d_%s %0d", index, acq_capture_kind[index], acq_capture_tick[index]);
    $fdisplay(fd, "start_tick %0d", acq_result["ho_start"]);
    $fdisplay(fd, "samples %0d", acq_samples.size());
    line = "";
    foreach (acq_samples[index]) begin
      line = {line, string'(8'h30 + 8'(acq_samples[index]))};
      if (line.len() == 64) begin
        $fdisplay(fd, "%s", line);
        line = "";
      end
    end
    if (line.len() > 0) $fdisplay(fd, "%s", line);
    $fclose(fd);
  endtask

  task automatic acq_model(input int search);
    string capture_path;
    string expect_path;
    string key;
    longint value;
    int fd;
    int status;
    capture_path = $sformatf("%s/acq_search%0d.txt", out_dir, search);
    expect_path = $sformatf("%s/acq_expect%0d.txt", out_dir, search);
    acq_write_capture(capture_path);
    status = $system($sformatf(
        "PYTHONPATH=dv/model python3 dv/model/gen_cold.py --expect %s --result %s > %s/acq_model%0d.log 2>&1",
        capture_path, expect_path, out_dir, search));
    if (status != 0) $fatal(1, "acquisition model failed (%0d), see %s/acq_model%0d.log", status, out_dir, search);
    acq_expect.delete();
    fd = $fopen(expect_path, "r");
    if (fd == 0) $fatal(1, "no model result %s", expect_path);
    while ($fscanf(fd, "%s %h", key, value) == 2) acq_expect[key] = value;
    $fclose(fd);
    if (!acq_expect.exists("sequence") || acq_expect["sequence"] != 1)
      fail($sformatf("search %0d: captures seen do not follow the model's decisions (see %s)", search,
                     expect_path));
  endtask

  task automatic acq_compare(input int search, input string key);
    checks++;
    if (!acq_expect.exists(key)) begin
      fail($sformatf("search %0d: the model gives no %s", search, key));
      return;
    end
    if (acq_result[key] != acq_expect[key])
      fail($sformatf("search %0d: %s 0x%0h, model 0x%0h", search, key, acq_result[key],
                     acq_expect[key]));
  endtask

  task automatic acq_search(input longint write_tick, output longint write_at);
    logic [31:0] status;
    logic [31:0] irq_status;
    logic [31:0] low;
    logic [31:0] high;
    longint capt;
    longint last_capt = 0;
    longint elapsed;
    bit first_poll = 1;
    string keys[$];
    acq_searches++;
    acq_capture_tick.delete();
    acq_capture_kind.delete();
    if (write_tick >= 0) begin
      if (write_tick - tick_now() < 8) $fatal(1, "search start tick %0d already passed", write_tick);
      wait_clocks(int'(write_tick - tick_now()));
    end

    // start, then follow the captures until the engine is idle
    acq_samples.delete();
    acq_recording = 1;
    write_at = tick_now();
    reg_write(`MW_REG_ACQ_CMD, 32'd1 << `MW_ACQ_CMD_START);
    forever begin
      wait_clocks(500);
      reg_read(`MW_REG_ACQ_STATUS, status);
      reg_read(`MW_REG_ACQ_CAPT_LO, low);
      reg_read(`MW_REG_ACQ_CAPT_HI, high);
      capt = {high[15:0], low};
      if (first_poll)
        expect_that(status[`MW_ACQ_ST_BUSY] && !status[`MW_ACQ_ST_DONE],
                    $sformatf("search %0d: ACQ_STATUS 0x%08h after the start", acq_searches, status));
      first_poll = 0;
      if (capt != last_capt) begin
        acq_capture_tick.push_back(capt);
        acq_capture_kind.push_back(status[13:12] == `MW_ACQ_DWELL ? "dwell" : "main");
        last_capt = capt;
      end
      if (!status[`MW_ACQ_ST_BUSY]) break;
    end
    acq_recording = 0;
    elapsed = tick_now() - write_at;
    acq_read_results();
    reg_read(A_IRQ_STATUS, irq_status);
    expect_that(irq_status[`MW_IRQ_ACQ_DONE],
                $sformatf("search %0d: IRQ_STATUS 0x%08h without ACQ_DONE", acq_searches, irq_status));
    reg_write(A_IRQ_STATUS, 32'd1 << `MW_IRQ_ACQ_DONE);
    $display("search %0d: start at tick %0d, captures %p %p, ACQ_STATUS 0x%08h, %0d clocks",
             acq_searches, write_at, acq_capture_kind, acq_capture_tick, acq_result["status"],
             acq_result["clocks"]);
    $display("search %0d: peak %0d second %0d cell 0x%08h noise %0d dwell %0d cell 0x%08h",
             acq_searches, acq_result["peak"], acq_result["second"], acq_result["cell"],
             acq_result["noise"], acq_result["dwell_peak"], acq_result["dwell_cell"]);
    $display("search %0d: handover carrier 0x%08h code 0x%08h chip %0d fraction 0x%08h start %0d tx %0d",
             acq_searches, acq_result["ho_carr"], acq_result["ho_code"], acq_result["ho_chip"],
             acq_result["ho_frac"], acq_result["ho_start"], acq_result["ho_tx"]);

    // captures: sample ticks after the start, the last one the register's
    expect_that(acq_capture_tick.size() > 0, $sformatf("search %0d: no capture seen", acq_searches));
    foreach (acq_capture_tick[index])
      expect_that(acq_capture_tick[index] % CLOCKS_PER_SAMPLE == 0 &&
                  acq_capture_tick[index] > write_at && acq_capture_tick[index] < tick_now(),
                  $sformatf("search %0d: capture at tick %0d", acq_searches,
                            acq_capture_tick[index]));
    expect_that(acq_capture_tick.size() == 0 || acq_result["capt"] == acq_capture_tick[$],
                $sformatf("search %0d: ACQ_CAPT %0d", acq_searches, acq_result["capt"]));
    expect_that(acq_result["clocks"] > 0 && acq_result["clocks"] <= elapsed,
                $sformatf("search %0d: ACQ_CLOCKS %0d for %0d clocks seen", acq_searches,
                          acq_result["clocks"], elapsed));

    // status and every result against the model on the same samples
    acq_model(acq_searches);
    expect_that(acq_result["status"][1:0] == 2'b10 && acq_result["status"][3] == 0 &&
                acq_result["status"][5] == 0 && acq_result["status"][13:12] == `MW_ACQ_IDLE,
                $sformatf("search %0d: ACQ_STATUS 0x%08h at the end", acq_searches,
                          acq_result["status"]));
    keys = '{"status", "peak", "second", "cell", "noise", "dwell_peak", "dwell_cell", "capt"};
    foreach (keys[index]) acq_compare(acq_searches, keys[index]);
    if (acq_expect.exists("record") && acq_expect["record"] != 0) begin
      keys = '{"ho_carr", "ho_code", "ho_chip", "ho_frac", "ho_start", "ho_tx"};
      foreach (keys[index]) acq_compare(acq_searches, keys[index]);
    end
  endtask

  // handover words against the truth at the start tick
  task automatic acq_check_truth();
    longint start;
    int chip;
    int fraction;
    longint transmit_epoch;
    int carrier_word;
    int code_word;
    real error_chips;
    longint carrier_error;
    longint code_error;
    start = acq_result["ho_start"];
    chain_init(start, chip, fraction, transmit_epoch, carrier_word, code_word);
    error_chips = real'(acq_result["ho_chip"]) + real'(acq_result["ho_frac"]) / 4294967296.0 -
        real'(chip) - real'(unsigned'(fraction)) / 4294967296.0;
    if (error_chips > 511.5) error_chips -= 1023.0;
    if (error_chips < -511.5) error_chips += 1023.0;
    carrier_error = longint'($signed(32'(acq_result["ho_carr"] + acq_carr_aid - carrier_word)));
    code_error = longint'($signed(32'(acq_result["ho_code"] + acq_code_aid - code_word)));
    $display("handover against truth at tick %0d: chip %0d.%08h true %0d.%08h, error %.3f chips, carrier %0d code %0d word units",
             start, acq_result["ho_chip"], acq_result["ho_frac"], chip, fraction, error_chips,
             carrier_error, code_error);
    expect_that(acq_result["ho_tx"] == ((start - 80 * acq_result["ho_chip"]) & MASK48),
                $sformatf("ACQ_HO_TX %0d for start %0d chip %0d", acq_result["ho_tx"], start,
                          acq_result["ho_chip"]));
    handover_tick = start;
    handover_error_ns = (error_chips < 0 ? -error_chips : error_chips) * 1e9 / 1.023e6;
    expect_that((error_chips < 0 ? -error_chips : error_chips) <= 0.5,
                $sformatf("handover code phase %.3f chips off truth", error_chips));
    expect_that((carrier_error < 0 ? -carrier_error : carrier_error) <= 131200,
                $sformatf("handover carrier word %0d off truth, more than a bin", carrier_error));
    expect_that((code_error < 0 ? -code_error : code_error) <= 90,
                $sformatf("handover code word %0d off truth", code_error));
  endtask

  // host correction of the transmit epoch: the true transmit time of chip 0 of the handover's
  // code period, from the true transmit time at the start tick
  task automatic apply_txcorr();
    logic [31:0] status;
    real phase;
    real truth;
    real epoch;
    longint true_epoch;
    longint correction;
    phase = 80.0 * (real'(acq_result["ho_chip"]) + real'(acq_result["ho_frac"]) / 4294967296.0);
    truth = real'(acq_result["ho_start"]) - chain_delay(acq_result["ho_start"]);
    epoch = (truth - phase) / real'(TICKS_PER_MS);
    true_epoch = longint'($floor(epoch + 0.5)) * TICKS_PER_MS;
    correction = true_epoch - acq_result["ho_tx"];
    $display("transmit-epoch correction %0d ticks to epoch %0d (%.2f ticks of code phase error)",
             correction, true_epoch, truth - phase - real'(true_epoch));
    expect_that(correction >= -64'sh8000_0000 && correction <= 64'sh7FFF_FFFF,
                $sformatf("transmit-epoch correction %0d does not fit TXCORR", correction));
    reg_write(window + W_TXCORR, 32'(correction));
    reg_read(window + W_STATUS, status);
    reg_write(window + W_CMD, 32'd4 | (status & 32'hF0));
    repeat (4) @(posedge clk);
    reg_read(window + W_STATUS, status);
    expect_that(status[13] == 0, "transmit-epoch correction refused for its generation");
  endtask

  task automatic channel_status(output logic [31:0] status);
    reg_read(window + W_STATUS, status);
  endtask

  // cold start: search with the aid in force, handover, lock, correction, then steering
  task automatic cold_start();
    logic [31:0] value;
    logic [31:0] status_before;
    logic [31:0] status_after;
    logic [31:0] irq_status;
    longint write_at;
    longint probe_write;
    longint probe_span;
    longint base;
    longint offset;
    longint target_start;
    real target_ticks;
    real distance;
    int count_before;
    int count_now;

    expect_that(chain_param("acq_groups") == `MW_ACQ_GROUPS &&
                chain_param("acq_bins") == `MW_ACQ_BINS && chain_param("acq_ms") == `MW_ACQ_MS,
                $sformatf("scenario sizes %0d/%0d/%0d, build %0d/%0d/%0d",
                          chain_param("acq_groups"), chain_param("acq_bins"),
                          chain_param("acq_ms"), `MW_ACQ_GROUPS, `MW_ACQ_BINS, `MW_ACQ_MS));

    // a holdover word away from AID_REF puts a nonzero aid in force
    while (frame_word.size() == 0) wait_clocks(1000);
    wait_clocks(100);
    check_frames();
    reg_read(A_CARR_AID, value);
    acq_carr_aid = int'(value);
    reg_read(A_CODE_AID, value);
    acq_code_aid = int'(value);
    expect_that(acq_carr_aid != 0 && acq_code_aid != 0,
                $sformatf("aid %0d/%0d in force for the search", acq_carr_aid, acq_code_aid));
    acq_configure();

    // a probe search on the disabled channel drops its handover, and its record gives the timing
    if (chain_param("acq_probe") != 0) begin
      channel_status(status_before);
      acq_target_off = 1;
      acq_search(-1, probe_write);
      acq_target_off = 0;
      expect_that(acq_result["status"][`MW_ACQ_ST_HO_DROP] && !acq_result["status"][`MW_ACQ_ST_HANDOVER],
                  $sformatf("probe search: ACQ_STATUS 0x%08h, the handover is not dropped",
                            acq_result["status"]));
      while (tick_now() < acq_result["ho_start"] + 200) wait_clocks(100);
      channel_status(status_after);
      reg_read(A_IRQ_STATUS, irq_status);
      expect_that(!status_after[0] && status_after[7:4] == status_before[7:4] && status_after[11] && !status_after[8],
                  $sformatf("probe drop: CH_STATUS 0x%08h before 0x%08h", status_after,
                            status_before));
      expect_that(irq_status[`MW_IRQ_HANDOVER_DROP] && !irq_status[IRQ_START_ERR],
                  $sformatf("probe drop: IRQ_STATUS 0x%08h", irq_status));
      reg_write(A_IRQ_STATUS, 32'd1 << `MW_IRQ_HANDOVER_DROP);
      probe_span = acq_result["ho_start"] - probe_write;

      // time the next start so that the start tick finds the code near chip 1,022
      target_ticks = chain_real("acq_target_chip") * 80.0;
      base = tick_now() + 5000;
      distance = target_ticks - code_within(base + probe_span);
      if (distance < 0) distance += real'(TICKS_PER_MS);
      target_start = base + longint'(distance);
      offset = (probe_write - target_start) % CLOCKS_PER_SAMPLE;
      if (offset < 0) offset += CLOCKS_PER_SAMPLE;
      target_start += offset;
      $display("probe: %0d ticks from the start command to the start tick; next start at %0d",
               probe_span, target_start);
    end else begin
      target_start = -1;
    end

    // the search that hands over
    reg_write(window + W_CTRL, 32'd1);
    channel_status(status_before);
    acq_search(target_start, write_at);
    expect_that(acq_result["status"][2] && acq_result["status"][4],
                $sformatf("no detection and handover: ACQ_STATUS 0x%08h", acq_result["status"]));
    acq_check_truth();
    if (chain_param("acq_probe") != 0) begin
      $display("wrap: start tick %0d, predicted %0d, handover chip %0d", acq_result["ho_start"],
               write_at + probe_span, acq_result["ho_chip"]);
      expect_that(acq_result["ho_chip"] >= 1020 || acq_result["ho_chip"] <= 2,
                  $sformatf("handover chip %0d is not near the wrap", acq_result["ho_chip"]));
    end
    while (tick_now() < acq_result["ho_start"] + 200) wait_clocks(100);
    start_cycle = cycle - (tick_now() - acq_result["ho_start"]);
    channel_status(status_after);
    reg_read(A_IRQ_STATUS, irq_status);
    // bit 11 is sticky, so a probe's drop still shows; a new drop would raise HANDOVER_DROP again
    expect_that(status_after[0] && status_after[7:4] == status_before[7:4] + 4'd1 &&
                status_after[11] == status_before[11] && !status_after[8],
                $sformatf("handover start: CH_STATUS 0x%08h, before 0x%08h", status_after, status_before));
    expect_that(!irq_status[`MW_IRQ_HANDOVER_DROP] && !irq_status[IRQ_START_ERR],
                $sformatf("handover start: IRQ_STATUS 0x%08h", irq_status));
    wait_lock();
    apply_txcorr();

    // steering from the next edge, then the solution follows the pulses
    reg_write(A_MODE, 32'(mode));
    reg_read(A_SOL_COUNT, value);
    count_before = int'(value);
    do begin
      wait_clocks(5000);
      reg_read(A_SOL_COUNT, value);
      count_now = int'(value);
    end while (count_now < count_before + 3);
    wait_clocks(3000);
    reg_read(A_DISC_STATUS, value);
    expect_that(value[0] == 0 && value[4] == 0,
                $sformatf("DISC_STATUS 0x%08h three epochs after the mode write", value));
    follow_pulses();
    first_valid_k = 1 << 30;
  endtask

  // take over the pulses once the next edge is posted, so every later posting is handled
  task automatic follow_pulses();
    int pulse;
    logic [31:0] low;
    logic [31:0] high;
    logic [31:0] irq_status;
    longint edge_tick;
    pulse = pulses;
    while (pulses == pulse) wait_clocks(100);
    pulse = pulses;
    do begin
      wait_clocks(1000);
      reg_read(A_EDGE_LO, low);
      reg_read(A_EDGE_HI, high);
      edge_tick = {high[15:0], low};
    end while (edge_tick <= pps_rise_tick);
    reg_read(A_IRQ_STATUS, irq_status);
    check_faults(irq_status);
    reg_write(A_IRQ_STATUS, irq_status);
    postings = pulse;
    handle_posting();
    pulse_tracking = 1;
    $display("pulses followed from pulse %0d", pulse + 1);
  endtask

  initial begin
    logic [31:0] value;
    logic [31:0] irq_status;
    longint tick_read;
    longint read_cycle;
    real rate_allowance_ns;

    load_scenario();
    chain_disc_reset();
    repeat (20) @(negedge clk);
    rst_n = 1;
    @(negedge clk);

    // tick of each clock from one read of the counter
    reg_read(A_ID, value);
    expect_that(value == 32'h4D57_0100, $sformatf("ID 0x%08h", value));
    read_cycle = cycle;
    reg_read(A_TICK_LO, value);
    tick_read = value;
    reg_read(A_TICK_HI, value);
    tick_offset = {value[15:0], 32'(tick_read)} - read_cycle;
    ticking = 1;

    configure();
    if (cold) begin
      pulse_tracking = 0;
      start_schedule();
      cold_start();
    end else begin
      warm_start();
      wait_lock();
      start_schedule();
    end

    forever begin
      while (irq !== 1'b1) begin
        @(negedge clk);
        if (frames_checked < frame_word.size()) check_frames();
      end
      reg_read(A_IRQ_STATUS, irq_status);
      reg_write(A_IRQ_STATUS, irq_status);
      check_faults(irq_status);
      if (irq_status[IRQ_EPOCH]) begin
        handle_epoch();
        if (!pred_committed) begin
          if (cold) begin
            commit_k = last_epoch_k + 1;
            first_valid_k = commit_k;
            frame_skip = frame_word.size();
          end
          commit_prediction();
        end
      end
      if (irq_status[IRQ_PPS_POSTED]) handle_posting();
      if (epochs_checked >= valid_epochs && postings >= last_epoch_k + 1) break;
    end
    while (pulses < postings && cycle < watchdog) @(negedge clk);

    // last pulse's width, the counters and the aid
    wait_clocks(width_expected + 2);
    check_frames();
    reg_read(A_PPS_COUNT, value);
    expect_that(value == 32'(pulses), $sformatf("PPS_COUNT %0d, pulses seen %0d", value, pulses));
    expect_that(pulses == postings,
                $sformatf("%0d pulses for %0d postings", pulses, postings));
    reg_read(A_IRQ_STATUS, irq_status);
    check_faults(irq_status);
    reg_read(A_DISC_STATUS, value);
    reg_read(A_CARR_AID, irq_status);
    if (mode == 2) begin
      expect_that(frames == 0, $sformatf("%0d DAC frames in measure-only mode", frames));
      expect_that(value[4], $sformatf("DISC_STATUS 0x%08h without measure-only", value));
      expect_that(irq_status == 0, $sformatf("carrier aid %0d in measure-only mode", irq_status));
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
    expect_that(pulses_truth >= valid_epochs,
                $sformatf("%0d pulses checked against truth", pulses_truth));

    reg_read(window + W_CN0, value);
    reg_read(window + W_STATUS, irq_status);
    $display("scenario %s: C/N0 %.1f dB-Hz reported (%.1f dB-Hz synthesized), channel status 0x%08h",
             scenario_name, real'(value[15:0]) / 10.0, chain_real("cn0_dbhz"), irq_status);
    $display("scenario %s: lock %.1f ms, %0d valid epochs, bias error mean %.3f ns max %.3f ns rms %.3f ns (tolerance %.3f ns)",
             scenario_name, lock_ms, epochs_checked,
             bias_err_sum / (epochs_checked > 0 ? epochs_checked : 1), bias_err_max,
             $sqrt(bias_err_sum2 / (epochs_checked > 0 ? epochs_checked : 1)), bias_tol_ns);
    $display("scenario %s: %0d postings, %0d pulses, correction against exact max %.4f ps, pulse against truth max %.3f ns (tolerance %.3f ns)",
             scenario_name, postings, pulses, corr_err_max, pulse_err_max, pulse_tol_ns);
    $display("scenario %s: %0d DAC frames, %0d with a nonzero aid, largest clock frequency error %.3g",
             scenario_name, frames, aid_changes, chain_freq_max());
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $fatal(1, "%0d of %0d checks failed", errors, checks);
    $finish;
  end

endmodule
