`include "mw_defs.vh"

module tb_fifo;

  localparam int WATCHDOG = 2_000_000;

  logic clk = 0;
  always #5 clk = ~clk;

  logic                         rst_n = 0;
  logic                         rec_valid = 0;
  logic                         rec_first = 0;
  logic [                 31:0] rec_data = 0;
  logic                         pop = 0;
  logic [`MW_FIFO_LEVEL_W-1:0] thresh = 1;
  wire                          empty;
  wire  [                 31:0] pop_data;
  wire  [`MW_FIFO_LEVEL_W-1:0] level;
  wire  [                 31:0] drop_count;
  wire                          drop_evt;
  wire                          avail_evt;

  mw_dump_fifo u_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_rec_valid(rec_valid),
      .s_rec_first(rec_first),
      .s_rec_data (rec_data),
      .s_pop      (pop),
      .s_pop_empty(empty),
      .s_pop_data (pop_data),
      .cfg_thresh (thresh),
      .level      (level),
      .drop_count (drop_count),
      .drop_evt   (drop_evt),
      .avail_evt  (avail_evt)
  );

  int checks = 0;
  int errors = 0;
  int clock = 0;

  task automatic fail(input string what);
    errors++;
    if (errors <= 40) $display("ERROR: clock %0d: %s", clock, what);
  endtask

  // the message is formatted only when the check fails
`define CHECK(ok, what) \
  begin \
    checks++; \
    if (!(ok)) fail(what); \
  end

  initial begin
    string out_dir;
    int file;
    logic [31:0] field[12];
    automatic int drops = 0;
    automatic int full_clocks = 0;
    automatic int pops = 0;

    if (!$value$plusargs("out=%s", out_dir)) $fatal(1, "no +out= given");
    file = $fopen({out_dir, "/fifo.trace"}, "r");
    if (file == 0) $fatal(1, "cannot open %s/fifo.trace", out_dir);

    // inputs: rst_n valid first data pop thresh; outputs: empty data level drops drop avail
    while ($fscanf(file, "%h %h %h %h %h %h %h %h %h %h %h %h\n", field[0], field[1], field[2],
                   field[3], field[4], field[5], field[6], field[7], field[8], field[9],
                   field[10], field[11]) == 12) begin
      @(negedge clk);
      rst_n = field[0][0];
      rec_valid = field[1][0];
      rec_first = field[2][0];
      rec_data = field[3];
      pop = field[4][0];
      thresh = field[5][`MW_FIFO_LEVEL_W-1:0];
      @(posedge clk);
      if (rst_n) begin
        `CHECK(empty === field[6][0], $sformatf("empty %b, expected %0d", empty, field[6]));
        `CHECK(level === field[8][`MW_FIFO_LEVEL_W-1:0], $sformatf(
              "level %0d, expected %0d", level, field[8]));
        `CHECK(pop_data === field[7], $sformatf("pop data 0x%08h, expected 0x%08h", pop_data,
                                               field[7]));
        `CHECK(drop_count === field[9], $sformatf("drop_count %0d, expected %0d", drop_count,
                                                 field[9]));
        `CHECK(drop_evt === field[10][0], $sformatf("drop_evt %b, expected %0d", drop_evt,
                                                   field[10]));
        `CHECK(avail_evt === field[11][0], $sformatf("avail_evt %b, expected %0d", avail_evt,
                                                    field[11]));
        if (field[10][0]) drops++;
        if (field[8] == 256) full_clocks++;
        if (pop && !field[6][0]) pops++;
      end
      clock++;
    end
    $fclose(file);
    $display("fifo: %0d clocks, %0d pops, %0d drops, %0d clocks full", clock, pops, drops,
             full_clocks);
    if (drops == 0 || full_clocks == 0) $fatal(1, "the trace never filled the FIFO");
    if (checks == 0 || errors != 0) $fatal(1, "%0d errors in %0d checks", errors, checks);
    $display("TEST PASSED");
    $finish;
  end

  always @(posedge clk) begin
    if (clock > WATCHDOG) $fatal(1, "watchdog: %0d clocks", WATCHDOG);
  end

endmodule

`undef CHECK
