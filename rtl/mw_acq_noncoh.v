`include "mw_defs.vh"

module mw_acq_noncoh #(
    parameter GROUPS = `MW_ACQ_GROUPS
) (
    input wire clk,
    input wire rst_n,

    input wire abort,
    input wire noise_clear,

    input wire                                    dump_valid,
    input wire [`MW_ACQ_TAPS*2*`MW_ACQ_ACC_W-1:0] dump_sums,
    input wire                                    dump_ms_first,
    input wire                                    dump_ms_last,
    input wire [             `MW_ACQ_PHASE_W-1:0] dump_k0,
    input wire [               `MW_ACQ_BIN_W-1:0] dump_tag,
    input wire                                    dump_first,
    input wire                                    dump_last,
    input wire                                    dump_main,

    output wire                      m_max_valid,
    output wire [ `MW_ACQ_TAP_W-1:0] m_max_tap,
    output wire [ `MW_ACQ_PHASE_W:0] m_max_phase,
    output wire [`MW_ACQ_CELL_W-1:0] m_max_value,
    output wire [ `MW_ACQ_BIN_W-1:0] m_max_tag,
    output wire                      m_max_main,
    output wire                      m_max_end,

    output wire [`MW_ACQ_NOISE_W-1:0] noise_sum,
    output wire                       busy
);

  localparam TAPS = `MW_ACQ_TAPS;
  localparam TAP_W = `MW_ACQ_TAP_W;
  localparam ACC_W = `MW_ACQ_ACC_W;
  localparam PHASE_W = `MW_ACQ_PHASE_W;
  localparam BIN_W = `MW_ACQ_BIN_W;
  localparam HOLD_W = `MW_ACQ_HOLD_W;
  localparam POWER_W = `MW_ACQ_POWER_W;
  localparam CELL_W = `MW_ACQ_CELL_W;
  localparam NOISE_W = `MW_ACQ_NOISE_W;
  localparam SHIFT = `MW_ACQ_HOLD_SHIFT;
  localparam MAX_W = CELL_W + BIN_W;
  localparam [PHASE_W:0] K = (GROUPS == 16) ? `MW_ACQ_PHASES : TAPS * GROUPS;
  localparam [TAP_W-1:0] TAP_LAST = {TAP_W{1'b1}};

  // holding bank: each sum keeps one bit below the rounding point and is
  // rounded on its way into the squarer, which saves a rounder per sum. The
  // bank shifts in every clock and settles to its top entry when idle.
  localparam HELD_W = HOLD_W + 1;

  reg [HELD_W-1:0] held_a_reg[0:TAPS-1];
  reg [HELD_W-1:0] held_b_reg[0:TAPS-1];

  genvar j;
  generate
    for (j = 0; j < TAPS; j = j + 1) begin : g_hold
      wire [HELD_W-1:0] next_a;
      wire [HELD_W-1:0] next_b;
      if (j == TAPS - 1) begin : g_top
        assign next_a = held_a_reg[j];
        assign next_b = held_b_reg[j];
      end else begin : g_inner
        assign next_a = held_a_reg[j+1];
        assign next_b = held_b_reg[j+1];
      end

      always @(posedge clk) begin
        if (dump_valid) begin
          held_a_reg[j] <= dump_sums[2*ACC_W*j+SHIFT-1+:HELD_W];
          held_b_reg[j] <= dump_sums[2*ACC_W*j+ACC_W+SHIFT-1+:HELD_W];
        end else begin
          held_a_reg[j] <= next_a;
          held_b_reg[j] <= next_b;
        end
      end

      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_low = ^{dump_sums[2*ACC_W*j+:SHIFT-1], dump_sums[2*ACC_W*j+ACC_W+:SHIFT-1]};
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  // dump attributes, held for the whole squarer run
  reg               run_reg;
  reg [  TAP_W-1:0] run_tap_reg;
  reg               ms_first_reg;
  reg               ms_last_reg;
  reg [PHASE_W-1:0] k0_reg;
  reg [  BIN_W-1:0] tag_reg;
  reg               first_reg;
  reg               last_reg;
  reg               main_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg     <= 1'b0;
      run_tap_reg <= {TAP_W{1'b0}};
    end else if (abort) begin
      run_reg <= 1'b0;
    end else if (dump_valid) begin
      run_reg     <= 1'b1;
      run_tap_reg <= {TAP_W{1'b0}};
    end else if (run_reg) begin
      run_reg     <= run_tap_reg != TAP_LAST;
      run_tap_reg <= run_tap_reg + {{(TAP_W - 1) {1'b0}}, 1'b1};
    end
  end

  always @(posedge clk) begin
    if (dump_valid) begin
      ms_first_reg <= dump_ms_first;
      ms_last_reg  <= dump_ms_last;
      k0_reg       <= dump_k0;
      tag_reg      <= dump_tag;
      first_reg    <= dump_first;
      last_reg     <= dump_last;
      main_reg     <= dump_main;
    end
  end

  // squarer: round, square, sum
  reg             v1_reg;
  reg             v2_reg;
  reg             v3_reg;
  reg             v4_reg;
  reg             v5_reg;
  reg [TAP_W-1:0] tap1_reg;
  reg [TAP_W-1:0] tap2_reg;
  reg [TAP_W-1:0] tap3_reg;
  reg [TAP_W-1:0] tap4_reg;
  reg [TAP_W-1:0] tap5_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      v1_reg <= 1'b0;
      v2_reg <= 1'b0;
      v3_reg <= 1'b0;
      v4_reg <= 1'b0;
      v5_reg <= 1'b0;
    end else begin
      v1_reg <= run_reg;
      v2_reg <= v1_reg;
      v3_reg <= v2_reg;
      v4_reg <= v3_reg;
      v5_reg <= v4_reg;
    end
  end

  always @(posedge clk) begin
    tap1_reg <= run_tap_reg;
    tap2_reg <= tap1_reg;
    tap3_reg <= tap2_reg;
    tap4_reg <= tap3_reg;
    tap5_reg <= tap4_reg;
  end

  wire        [  HELD_W-1:0] round_a = held_a_reg[0] + {{(HELD_W - 1) {1'b0}}, 1'b1};
  wire        [  HELD_W-1:0] round_b = held_b_reg[0] + {{(HELD_W - 1) {1'b0}}, 1'b1};

  reg signed  [  HOLD_W-1:0] a1_reg;
  reg signed  [  HOLD_W-1:0] b1_reg;
  reg         [ POWER_W-1:0] sq_a2_reg;
  reg         [ POWER_W-1:0] sq_b2_reg;
  reg         [ POWER_W-1:0] power3_reg;

  wire signed [2*HOLD_W-1:0] sq_a = a1_reg * a1_reg;
  wire signed [2*HOLD_W-1:0] sq_b = b1_reg * b1_reg;

  always @(posedge clk) begin
    a1_reg     <= round_a[HELD_W-1:1];
    b1_reg     <= round_b[HELD_W-1:1];
    sq_a2_reg  <= sq_a[POWER_W-1:0];
    sq_b2_reg  <= sq_b[POWER_W-1:0];
    power3_reg <= sq_a2_reg + sq_b2_reg;
  end

  // noncoherent cells, read in stage 2 and written back in stage 4
  wire [CELL_W-1:0] cell_rd_data;
  reg  [CELL_W-1:0] cell4_reg;

  wire [CELL_W-1:0] cell_base = ms_first_reg ? {CELL_W{1'b0}} : cell_rd_data;

  always @(posedge clk) begin
    cell4_reg <= cell_base + {{(CELL_W - POWER_W) {1'b0}}, power3_reg};
  end

  mw_ram_2p #(
      .DEPTH     (TAPS),
      .WIDTH     (CELL_W),
      .ADDR_WIDTH(TAP_W)
  ) u_cells (
      .clk    (clk),
      .wr_en  (v4_reg),
      .wr_addr(tap4_reg),
      .wr_data(cell4_reg),
      .rd_en  (v2_reg && !ms_first_reg),
      .rd_addr(tap2_reg),
      .rd_data(cell_rd_data)
  );

  // bin maxima, read in stage 3 and written in stage 5
  wire [ MAX_W-1:0] max_rd_data;
  wire [CELL_W-1:0] max_old = max_rd_data[CELL_W-1:0];
  wire              max_take = first_reg || (cell4_reg > max_old);
  reg  [CELL_W-1:0] max_value5_reg;
  reg  [ BIN_W-1:0] max_tag5_reg;
  reg  [ PHASE_W:0] phase5_reg;
  reg               noise_add5_reg;
  reg  [CELL_W-1:0] cell5_reg;

  wire [ PHASE_W:0] phase4 = {1'b0, k0_reg} + {{(PHASE_W + 1 - TAP_W) {1'b0}}, tap4_reg};

  always @(posedge clk) begin
    if (max_take) begin
      max_value5_reg <= cell4_reg;
      max_tag5_reg   <= tag_reg;
    end else begin
      max_value5_reg <= max_old;
      max_tag5_reg   <= max_rd_data[MAX_W-1:CELL_W];
    end
    phase5_reg     <= phase4;
    noise_add5_reg <= v4_reg && ms_last_reg && main_reg && (phase4 < K);
    cell5_reg      <= cell4_reg;
  end

  wire max_write = v5_reg && ms_last_reg;

  mw_ram_2p #(
      .DEPTH     (TAPS),
      .WIDTH     (MAX_W),
      .ADDR_WIDTH(TAP_W)
  ) u_maxima (
      .clk    (clk),
      .wr_en  (max_write),
      .wr_addr(tap5_reg),
      .wr_data({max_tag5_reg, max_value5_reg}),
      .rd_en  (v3_reg && ms_last_reg && !first_reg),
      .rd_addr(tap3_reg),
      .rd_data(max_rd_data)
  );

  // noise sum
  reg [NOISE_W-1:0] noise_reg;

  always @(posedge clk) begin
    if (!rst_n || noise_clear) begin
      noise_reg <= {NOISE_W{1'b0}};
    end else if (noise_add5_reg) begin
      noise_reg <= noise_reg + {{(NOISE_W - CELL_W) {1'b0}}, cell5_reg};
    end
  end

  // maxima of the last pass of a group
  assign m_max_valid = v5_reg && ms_last_reg && last_reg;
  assign m_max_tap   = tap5_reg;
  assign m_max_phase = phase5_reg;
  assign m_max_value = max_value5_reg;
  assign m_max_tag   = max_tag5_reg;
  assign m_max_main  = main_reg;
  assign m_max_end   = tap5_reg == TAP_LAST;
  assign noise_sum   = noise_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_square = ^{round_a[0], round_b[0], sq_a[2*HOLD_W-1:POWER_W], sq_b[2*HOLD_W-1:POWER_W]};
  /* verilator lint_on UNUSEDSIGNAL */

  assign busy = run_reg || v1_reg || v2_reg || v3_reg || v4_reg || v5_reg;

endmodule
