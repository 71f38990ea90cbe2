module mw_sol_csmul #(
    parameter A_W = 33,
    parameter B_W = 33,
    parameter P_W = A_W + B_W
) (
    input  wire [A_W-1:0] a,
    input  wire [B_W-1:0] b,
    input  wire [P_W-1:0] addend,
    output wire [P_W-1:0] sum,
    output wire [P_W-1:0] carry
);

  // rows: one per bit of b, the top one negated as its complement plus one, and the addend
  localparam ROWS = B_W + 2;
  localparam LEVELS = levels(ROWS);

  function integer next_rows;
    input integer rows;
    begin
      next_rows = (rows > 2) ? ((rows / 3) * 2 + rows % 3) : rows;
    end
  endfunction

  function integer rows_at;
    input integer rows;
    input integer depth;
    integer k;
    begin
      rows_at = rows;
      for (k = 0; k < depth; k = k + 1) rows_at = next_rows(rows_at);
    end
  endfunction

  function integer levels;
    input integer rows;
    integer left;
    begin
      levels = 0;
      left   = rows;
      while (left > 2) begin
        left   = next_rows(left);
        levels = levels + 1;
      end
    end
  endfunction

  wire [P_W-1:0] a_ext = {{(P_W - A_W) {a[A_W-1]}}, a};

  // rows of each level of 3:2 compressors; rows past a level's count are zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [P_W-1:0] tree[0:LEVELS][0:ROWS-1]  /* verilator split_var */;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar row, level, group;
  generate
    for (row = 0; row < B_W - 1; row = row + 1) begin : g_partial
      assign tree[0][row] = b[row] ? (a_ext << row) : {P_W{1'b0}};
    end
    assign tree[0][B_W-1] = b[B_W-1] ? ~(a_ext << (B_W - 1)) : {P_W{1'b0}};
    assign tree[0][B_W]   = {{(P_W - 1) {1'b0}}, b[B_W-1]};
    assign tree[0][B_W+1] = addend;

    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      localparam integer N = rows_at(ROWS, level);
      localparam integer G = N / 3;
      for (group = 0; group < G; group = group + 1) begin : g_csa
        wire [P_W-1:0] x = tree[level][3*group];
        wire [P_W-1:0] y = tree[level][3*group+1];
        wire [P_W-1:0] z = tree[level][3*group+2];
        assign tree[level+1][2*group]   = x ^ y ^ z;
        assign tree[level+1][2*group+1] = ((x & y) | (x & z) | (y & z)) << 1;
      end
      for (row = 3 * G; row < N; row = row + 1) begin : g_pass
        assign tree[level+1][2*G+row-3*G] = tree[level][row];
      end
      for (row = 2 * G + N - 3 * G; row < ROWS; row = row + 1) begin : g_zero
        assign tree[level+1][row] = {P_W{1'b0}};
      end
    end
  endgenerate

  assign sum   = tree[LEVELS][0];
  assign carry = tree[LEVELS][1];

endmodule
