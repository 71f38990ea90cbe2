module tb_ram;

  localparam CYCLES = 20000;
  localparam WATCHDOG = 5 * CYCLES;
  localparam UNITS = 5;

  logic clk = 0;
  always #5 clk = ~clk;

  wire [UNITS-1:0] done;
  int checks[UNITS];
  int errors[UNITS];
  int collisions[3];

  // macro shapes and flop shapes
  ram_1p_check #(
      .DEPTH(1023),
      .WIDTH(64),
      .ADDR_WIDTH(10),
      .CYCLES(CYCLES)
  ) u_1p_macro (
      .clk   (clk),
      .done  (done[0]),
      .checks(checks[0]),
      .errors(errors[0])
  );

  ram_1p_check #(
      .DEPTH(64),
      .WIDTH(16),
      .ADDR_WIDTH(6),
      .CYCLES(CYCLES)
  ) u_1p_flops (
      .clk   (clk),
      .done  (done[1]),
      .checks(checks[1]),
      .errors(errors[1])
  );

  ram_2p_check #(
      .DEPTH(384),
      .WIDTH(32),
      .ADDR_WIDTH(9),
      .CYCLES(CYCLES)
  ) u_2p_512 (
      .clk       (clk),
      .done      (done[2]),
      .checks    (checks[2]),
      .errors    (errors[2]),
      .collisions(collisions[0])
  );

  ram_2p_check #(
      .DEPTH(256),
      .WIDTH(32),
      .ADDR_WIDTH(8),
      .CYCLES(CYCLES)
  ) u_2p_256 (
      .clk       (clk),
      .done      (done[3]),
      .checks    (checks[3]),
      .errors    (errors[3]),
      .collisions(collisions[1])
  );

  ram_2p_check #(
      .DEPTH(32),
      .WIDTH(24),
      .ADDR_WIDTH(5),
      .CYCLES(CYCLES)
  ) u_2p_flops (
      .clk       (clk),
      .done      (done[4]),
      .checks    (checks[4]),
      .errors    (errors[4]),
      .collisions(collisions[2])
  );

  // end of test and cycle watchdog
  initial begin
    int total_checks;
    int total_errors;
    for (int cycle = 0; done !== {UNITS{1'b1}}; cycle++) begin
      if (cycle > WATCHDOG) $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG);
      @(posedge clk);
    end

    total_checks = 0;
    total_errors = 0;
    for (int i = 0; i < UNITS; i++) begin
      total_checks += checks[i];
      total_errors += errors[i];
      if (checks[i] == 0) $fatal(1, "instance %0d made no check", i);
    end
    for (int i = 0; i < 3; i++) begin
      if (collisions[i] == 0) $fatal(1, "2p instance %0d met no collision", i);
    end
    $display("%0d checks, %0d errors", total_checks, total_errors);
    if (total_errors != 0) $fatal(1, "%0d read data mismatches", total_errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
