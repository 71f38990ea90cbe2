// APB3 master; drives on the falling edge and samples on the rising edge
module apb_master (
    input  logic        clk,
    input  logic        rst_n,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [15:0] paddr,
    output logic [31:0] pwdata,
    input  logic [31:0] prdata,
    input  logic        pready,
    input  logic        pslverr
);

  initial begin
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = 0;
    pwdata = 0;
  end

  // setup and access phases driven alone, for a reset in mid-transfer
  task automatic setup(input bit write, input logic [15:0] address, input logic [31:0] data);
    psel = 1;
    penable = 0;
    pwrite = write;
    paddr = address;
    pwdata = data;
  endtask

  task automatic access();
    penable = 1;
  endtask

  task automatic idle();
    psel = 0;
    penable = 0;
    pwrite = 0;
  endtask

  // called just after a falling edge; returns just after a falling edge with the bus idle
  task automatic transfer(input bit write, input logic [15:0] address, input logic [31:0] data,
                          input int max_wait, output logic [31:0] read_data,
                          output logic error, output int waits, output bit timed_out);
    psel = 1;
    penable = 0;
    pwrite = write;
    paddr = address;
    pwdata = data;
    @(negedge clk);
    penable = 1;
    waits = 0;
    timed_out = 0;
    forever begin
      @(posedge clk);
      if (pready === 1'b1) begin
        read_data = prdata;
        error = pslverr;
        break;
      end
      waits++;
      if (waits > max_wait + 4) begin
        timed_out = 1;
        read_data = 'x;
        error = 'x;
        break;
      end
    end
    @(negedge clk);
    psel = 0;
    penable = 0;
    pwrite = 0;
  endtask

endmodule
