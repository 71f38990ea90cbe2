module ram_2p_check #(
    parameter DEPTH = 32,
    parameter WIDTH = 24,
    parameter ADDR_WIDTH = 5,
    parameter CYCLES = 20000
) (
    input  wire  clk,
    output logic done,
    output int   checks,
    output int   errors,
    output int   collisions
);

  logic                  wr_en;
  logic [ADDR_WIDTH-1:0] wr_addr;
  logic [     WIDTH-1:0] wr_data;
  logic                  rd_en;
  logic [ADDR_WIDTH-1:0] rd_addr;
  wire  [     WIDTH-1:0] rd_data;

  mw_ram_2p #(
      .DEPTH     (DEPTH),
      .WIDTH     (WIDTH),
      .ADDR_WIDTH(ADDR_WIDTH)
  ) u_dut (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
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
    collisions = 0;
    wr_en = 0;
    rd_en = 0;
    wr_addr = '0;
    rd_addr = '0;
    wr_data = '0;
    expected_known = 0;
    repeat (2) @(negedge clk);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // read data holds until the next read
      if (expected_known) begin
        checks++;
        if (rd_data !== expected) begin
          errors++;
          if (errors < 10)
            $error("2p %0dx%0d: rd_data %h, expected %h", DEPTH, WIDTH, rd_data, expected);
        end
      end

      // next accesses, sometimes on one word to cover the collision
      wr_en = (cycle < 2 * DEPTH) || ($urandom % 2 == 0);
      rd_en = ($urandom % 3) != 0;
      wr_addr = ADDR_WIDTH'($urandom % DEPTH);
      rd_addr = ($urandom % 16 == 0) ? wr_addr : ADDR_WIDTH'($urandom % DEPTH);
      wr_data = random_word();

      // a read of the word written in the same clock may return anything
      if (rd_en) begin
        expected = model[rd_addr];
        expected_known = written[rd_addr] && !(wr_en && wr_addr == rd_addr);
        if (wr_en && wr_addr == rd_addr) collisions++;
      end
      if (wr_en) begin
        model[wr_addr]   = wr_data;
        written[wr_addr] = 1;
      end
      @(negedge clk);
    end

    wr_en = 0;
    rd_en = 0;
    done = 1;
  end

endmodule
