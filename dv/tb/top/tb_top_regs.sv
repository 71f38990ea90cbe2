`include "mw_defs.vh"

module tb_top_regs;

  localparam int WATCHDOG = 20_000_000;
  localparam int CLOCKS_PER_SAMPLE = 5;

  localparam int OP_WRITE = 0;
  localparam int OP_READ = 1;
  localparam int OP_IDLE = 2;
  localparam int OP_SAMPLES = 3;
  localparam int OP_IRQ = 4;
  localparam int OP_RESET = 5;
  localparam int OP_RESET_IN_TRANSFER = 6;
  localparam int OP_GLITCH = 7;
  localparam int OP_READ_TICK = 8;
  localparam int OP_SETUP_IN_RESET = 9;
  localparam int OP_WRITE_START = 10;
  localparam int OP_WAIT_IRQ = 11;
  localparam int OP_ADD_STEP = 12;
  localparam int OP_READ_SAVE = 13;
  localparam int OP_READ_SAME = 14;
  localparam int OP_READ_DIFFERENT = 15;
  localparam int OP_W1C_MEET = 16;
  localparam int OP_WAIT_PPS = 17;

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

  int checks = 0;
  int errors = 0;
  int line_number = 0;
  longint unsigned cycle = 0;

  task automatic fail(input string what);
    errors++;
    if (errors <= 30) $display("ERROR: op %0d, cycle %0d: %s", line_number, cycle, what);
  endtask

  // the message is formatted only when the check fails
`define CHECK(ok, what) \
  begin \
    checks++; \
    if (!(ok)) fail(what); \
  end

  always @(posedge clk) cycle <= cycle + 1;

  // sample source: five clocks apart, with one odd gap or one odd sample on request
  bit samples_on = 0;
  int glitch_request = 0;
  int gap = CLOCKS_PER_SAMPLE;
  int since_sample = 0;
  bit odd_pending = 0;
  longint unsigned odd_cycle = 0;
  always @(negedge clk) begin
    sample_valid = 0;
    if (samples_on) begin
      since_sample++;
      // regular samples are held back for five clocks before an odd sample, so it is always
      // six or more clocks late
      if (odd_pending && cycle == odd_cycle) begin
        sample_valid = 1;
        sample_data = $urandom;
        since_sample = 0;
        gap = CLOCKS_PER_SAMPLE;
        odd_pending = 0;
      end else if (since_sample >= gap && !(odd_pending && cycle + CLOCKS_PER_SAMPLE >= odd_cycle))
      begin
        sample_valid = 1;
        sample_data = $urandom;
        since_sample = 0;
        gap = CLOCKS_PER_SAMPLE;
        if (glitch_request != 0) begin
          gap = glitch_request;
          glitch_request = 0;
        end
      end
    end
  end

  // outputs held while in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      `CHECK(pready === 1'b0, "pready not low in reset");
    end
  end

  task automatic reset_checks();
    `CHECK(pps === 1'b0, "pps not low in reset");
    `CHECK(irq === 1'b0, "irq not low in reset");
    `CHECK(spi_sclk === 1'b0, "sclk not low in reset");
    `CHECK(spi_cs_n === 1'b1, "cs_n not high in reset");
  endtask

  // T is zero in the first clock with rst_n high, and moves by every time step
  longint unsigned release_cycle = 0;
  logic [47:0] tick_offset = 0;
  logic [31:0] saved[4];

  task automatic run_reset(input int clocks);
    rst_n = 0;
    repeat (clocks) @(negedge clk);
    reset_checks();
    rst_n = 1;
    release_cycle = cycle;
    tick_offset = 0;
  endtask

  task automatic setup_in_reset(input logic [15:0] address, input logic [31:0] data,
                                input bit write, input int clocks, input logic [31:0] mask,
                                input logic expect_error);
    int waits;
    rst_n = 0;
    repeat (clocks) @(negedge clk);
    u_apb.setup(write, address, data);
    @(negedge clk);
    reset_checks();
    rst_n = 1;
    release_cycle = cycle;
    tick_offset = 0;
    u_apb.access();
    waits = 0;
    forever begin
      @(posedge clk);
      if (pready === 1'b1) break;
      waits++;
      if (waits > 4) break;
    end
    `CHECK(waits == 1, $sformatf("setup in reset: pready after %0d wait clocks, expected 1", waits));
    `CHECK(pslverr === expect_error, $sformatf("setup in reset 0x%04h: pslverr %b", address,
                                              pslverr));
    if (!write) begin
      `CHECK((prdata & mask) === (data & mask), $sformatf(
            "setup in reset: read 0x%04h = 0x%08h, expected 0x%08h", address, prdata, data));
    end
    @(negedge clk);
    u_apb.idle();
  endtask

  task automatic reset_in_transfer(input logic [15:0] address, input logic [31:0] data,
                                   input bit write, input int clocks);
    u_apb.setup(write, address, data);
    @(negedge clk);
    u_apb.access();
    rst_n = 0;
    repeat (clocks) @(negedge clk);
    u_apb.idle();
    reset_checks();
    rst_n = 1;
  endtask

  string test_name;
  string out_dir;

  initial begin
    int file;
    int count;
    logic [31:0] op, address, data, mask, expect_error, max_wait;
    logic [31:0] read_data;
    logic error;
    int waits;
    bit timed_out;

    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test= given");
    if (!$value$plusargs("out=%s", out_dir)) $fatal(1, "no +out= given");
    file = $fopen({out_dir, "/", test_name, ".ops"}, "r");
    if (file == 0) $fatal(1, "cannot open %s/%s.ops", out_dir, test_name);

    @(negedge clk);
    rst_n = 0;
    repeat (3) @(negedge clk);
    rst_n = 1;
    release_cycle = cycle;
    @(negedge clk);

    forever begin
      count = $fscanf(file, "%h %h %h %h %h %h\n", op, address, data, mask, expect_error,
                      max_wait);
      if (count != 6) break;
      line_number++;
      case (op)
        OP_WRITE: begin
          u_apb.transfer(1, address[15:0], data, max_wait, read_data, error, waits, timed_out);
          `CHECK(!timed_out, $sformatf("write 0x%04h: no pready", address));
          `CHECK(error === expect_error[0], $sformatf(
                "write 0x%04h = 0x%08h: pslverr %b, expected %0d", address, data, error,
                expect_error));
          `CHECK(waits < max_wait, $sformatf("write 0x%04h: %0d wait states", address, waits));
        end
        OP_READ: begin
          u_apb.transfer(0, address[15:0], 0, max_wait, read_data, error, waits, timed_out);
          `CHECK(!timed_out, $sformatf("read 0x%04h: no pready", address));
          `CHECK(error === expect_error[0], $sformatf(
                "read 0x%04h: pslverr %b, expected %0d", address, error, expect_error));
          `CHECK(!$isunknown(read_data & mask), $sformatf("read 0x%04h: unknown data", address));
          `CHECK((read_data & mask) === (data & mask), $sformatf(
                "read 0x%04h: 0x%08h, expected 0x%08h (mask 0x%08h)", address, read_data, data,
                mask));
          `CHECK(waits < max_wait, $sformatf("read 0x%04h: %0d wait states", address, waits));
        end
        OP_READ_TICK: begin
          logic [47:0] tick;
          tick = 48'(cycle - release_cycle) + tick_offset;
          u_apb.transfer(0, address[15:0], 0, max_wait, read_data, error, waits, timed_out);
          `CHECK(!timed_out && error === 1'b0, "TICK_LO read failed");
          `CHECK(read_data === tick[31:0], $sformatf("TICK_LO 0x%08h, expected 0x%08h",
                                                     read_data, tick[31:0]));
          u_apb.transfer(0, address[15:0] + 16'h4, 0, max_wait, read_data, error, waits,
                         timed_out);
          `CHECK(!timed_out && error === 1'b0, "TICK_HI read failed");
          `CHECK(read_data === {16'b0, tick[47:32]}, $sformatf(
                 "TICK_HI 0x%08h, expected 0x%04h", read_data, tick[47:32]));
        end
        OP_WRITE_START: begin
          logic [47:0] start;
          start = 48'(cycle - release_cycle) + tick_offset + 48'(data);
          u_apb.transfer(1, address[15:0], start[31:0], max_wait, read_data, error, waits,
                         timed_out);
          `CHECK(!timed_out && error === 1'b0, "START_LO write failed");
          u_apb.transfer(1, address[15:0] + 16'h4, {16'b0, start[47:32]}, max_wait, read_data,
                         error, waits, timed_out);
          `CHECK(!timed_out && error === 1'b0, "START_HI write failed");
        end
        OP_WAIT_IRQ: begin
          longint started;
          started = cycle;
          forever begin
            u_apb.transfer(0, address[15:0], 0, max_wait, read_data, error, waits, timed_out);
            if (timed_out || (read_data & data) == data || cycle - started > mask) break;
          end
          `CHECK(!timed_out && (read_data & data) == data, $sformatf(
                 "IRQ_STATUS bits 0x%05h not set within %0d clocks", data, mask));
        end
        OP_WAIT_PPS: begin
          // returns in the clock after the rising edge of the pin
          longint started;
          logic previous;
          started = cycle;
          previous = pps;
          forever begin
            @(negedge clk);
            if (previous === 1'b0 && pps === 1'b1) break;
            previous = pps;
            if (cycle - started > mask) break;
          end
          `CHECK(pps === 1'b1, $sformatf("no pulse within %0d clocks", mask));
        end
        OP_ADD_STEP: tick_offset = tick_offset + {{16{data[31]}}, data};
        OP_READ_SAVE, OP_READ_SAME, OP_READ_DIFFERENT: begin
          u_apb.transfer(0, address[15:0], 0, max_wait, read_data, error, waits, timed_out);
          `CHECK(!timed_out && error === 1'b0 && !$isunknown(read_data), $sformatf(
                 "read 0x%04h failed", address));
          if (op == OP_READ_SAVE) saved[data] = read_data;
          if (op == OP_READ_SAME) begin
            `CHECK(read_data === saved[data], $sformatf(
                   "read 0x%04h: 0x%08h, expected the earlier 0x%08h", address, read_data,
                   saved[data]));
          end
          if (op == OP_READ_DIFFERENT) begin
            `CHECK(read_data !== saved[data], $sformatf(
                   "read 0x%04h: 0x%08h, expected a new value", address, read_data));
          end
        end
        OP_W1C_MEET: begin
          // a sample in clock s is checked, and its cadence event raised, in clock s + 1, and
          // a write with its setup in clock w completes in clock w + 1, so the event falls
          // mask clocks after the completing clock
          longint unsigned setup_cycle;
          setup_cycle = cycle + 12;
          odd_cycle = setup_cycle + longint'($signed(mask));
          odd_pending = 1;
          while (cycle != setup_cycle) @(negedge clk);
          u_apb.transfer(1, address[15:0], data, max_wait, read_data, error, waits, timed_out);
          `CHECK(!timed_out && error === 1'b0, "IRQ_STATUS write failed");
          `CHECK(waits == 0, $sformatf("IRQ_STATUS write: %0d wait states", waits));
          repeat (8) if (odd_pending) @(negedge clk);
          `CHECK(!odd_pending, "odd sample not sent");
        end
        OP_SETUP_IN_RESET:
        setup_in_reset(address[15:0], data, mask[0], mask >> 1, max_wait, expect_error[0]);
        OP_IDLE: repeat (data) @(negedge clk);
        OP_SAMPLES: begin
          samples_on = data[0];
          since_sample = 0;
        end
        OP_GLITCH: begin
          // the sample after the next comes data clocks after it
          glitch_request = data;
          repeat (data + 2 * CLOCKS_PER_SAMPLE + 1) @(negedge clk);
        end
        OP_IRQ: begin
          `CHECK(irq === data[0], $sformatf("irq %b, expected %0d", irq, data));
        end
        OP_RESET: run_reset(data);
        OP_RESET_IN_TRANSFER: reset_in_transfer(address[15:0], data, mask[0], max_wait);
        default: $fatal(1, "unknown op %0d at line %0d", op, line_number);
      endcase
    end
    $fclose(file);

    if (line_number == 0) $fatal(1, "empty operation list");
    $display("%s: %0d operations, %0d checks, %0d errors", test_name, line_number, checks, errors);
    if (checks == 0 || errors != 0) $fatal(1, "%0d errors in %0d checks", errors, checks);
    $display("TEST PASSED");
    $finish;
  end

  always @(posedge clk) begin
    if (cycle > WATCHDOG) $fatal(1, "watchdog: %0d clocks", WATCHDOG);
  end

endmodule

`undef CHECK
