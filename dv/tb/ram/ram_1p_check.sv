module ram_1p_check #(
    parameter DEPTH = 64,
    parameter WIDTH = 16,
    parameter ADDR_WIDTH = 6,
    parameter CYCLES = 20000
) (
    input  wire  clk,
    output logic done,
    output int   checks,
    output int   errors
);

  logic                  en;
  logic                  we;
  logic [ADDR_WIDTH-1:0] addr;
  logic [     WIDTH-1:0] wdata;
  wire  [     WIDTH-1:0] rdata;

  mw_ram_1p #(
      .DEPTH     (DEPTH),
      .WIDTH     (WIDTH),
      .ADDR_WIDTH(ADDR_WIDTH)
  ) u_dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  // reference array
  logic [WIDTH-1:0] model[DEPTH];
  bit               written[DEPTH];
  logic [WIDTH-1:0] expected;
  bit               expected_known;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) word = (word << 32) | WIDTH'($urandom);
    return word;
  endfunction

  initial begin
    done = 0;
    checks = 0;
    errors = 0;
    en = 0;
    we = 0;
    addr = '0;
    wdata = '0;
    expected_known = 0;
    repeat (2) @(negedge clk);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // read data holds until the next read
      if (expected_known) begin
        checks++;
        if (rdata !== expected) begin
          errors++;
          if (errors < 10)
            $error("1p %0dx%0d: rdata %h, expected %h", DEPTH, WIDTH, rdata, expected);
        end
      end

      // next access, a write-heavy first pass fills the array
      en = ($urandom % 4) != 0;
      we = (cycle < 2 * DEPTH) ? ($urandom % 4 != 0) : ($urandom % 3 == 0);
      addr = ADDR_WIDTH'($urandom % DEPTH);
      wdata = random_word();
      if (en && we) begin
        model[addr]   = wdata;
        written[addr] = 1;
      end else if (en) begin
        expected = model[addr];
        expected_known = written[addr];
      end
      @(negedge clk);
    end

    en = 0;
    done = 1;
  end

endmodule
