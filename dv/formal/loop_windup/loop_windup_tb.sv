`include "mw_defs.vh"

module loop_windup_tb (
    input wire clk,

    input wire                   start,
    input wire                   seed,
    input wire                   div_busy,
    input wire [`MW_LMODE_W-1:0] mode_start,
    input wire                   hand_off,
    input wire                   to_wide,
    input wire [          130:0] state_in,

    input wire [`MW_SHIFT_W-1:0] shift_k1,
    input wire [`MW_SHIFT_W-1:0] shift_k2,
    input wire [`MW_SHIFT_W-1:0] shift_k3,
    input wire [`MW_SHIFT_W-1:0] shift_f1,
    input wire [`MW_SHIFT_W-1:0] shift_f2,
    input wire [`MW_SHIFT_W-1:0] shift_d,

    input wire signed [             38:0] product,
    input wire        [             15:0] quot,
    input wire        [`MW_AID_REM_W-1:0] rem
);

  // the filter's own steps in the engine's order; the steps between them leave it unchanged
  reg [`MW_LSTEP_W-1:0] step = `MW_LSTEP_IDLE;
  always @(posedge clk) begin
    case (step)
      `MW_LSTEP_IDLE: if (start) step <= `MW_LSTEP_GAIN_K1;
      `MW_LSTEP_TAKE_K1: step <= `MW_LSTEP_TAKE_F1;
      `MW_LSTEP_AID_NUM: step <= `MW_LSTEP_TAKE_DLL;
      `MW_LSTEP_DLL_SPLIT: step <= `MW_LSTEP_WAIT_AID;
      `MW_LSTEP_WAIT_AID: step <= `MW_LSTEP_IDLE;
      default: step <= step + 1'b1;
    endcase
  end

  wire [130:0] state_out;
  wire [25:0] aid_num;
  wire signed [23:0] cw;
  wire signed [15:0] q;
  wire signed [20:0] di;

  mw_loop_filter u_filter (
      .clk       (clk),
      .step      (step),
      .start     (start),
      .seed      (seed),
      .div_busy  (div_busy),
      .mode_start(mode_start),
      .hand_off  (hand_off),
      .to_wide   (to_wide),
      .state_in  (state_in),
      .state_out (state_out),
      .shift_k1  (shift_k1),
      .shift_k2  (shift_k2),
      .shift_k3  (shift_k3),
      .shift_f1  (shift_f1),
      .shift_f2  (shift_f2),
      .shift_d   (shift_d),
      .product   (product),
      .quot      (quot),
      .rem       (rem),
      .aid_num   (aid_num),
      .cw        (cw),
      .q         (q),
      .di        (di)
  );

  wire signed [47:0] out_a = state_out[130:83];
  wire signed [47:0] out_f = state_out[82:35];
  wire [23:0] out_dfrac = state_out[23:0];

  localparam signed [63:0] FILT_MAX = 64'sh0000_7FFF_FFFF_FFFF;
  localparam signed [63:0] FILT_MIN = -64'sh0000_8000_0000_0000;

  function automatic signed [63:0] sat48(input signed [63:0] value);
    sat48 = value > FILT_MAX ? FILT_MAX : (value < FILT_MIN ? FILT_MIN : value);
  endfunction

  // accumulator and addend of each two-clock addition
  wire signed [63:0] sum_now = {{8{u_filter.sum_reg[55]}}, u_filter.sum_reg};
  wire signed [63:0] addend_now = {{8{u_filter.addend[55]}}, u_filter.addend};
  wire low_step = step == `MW_LSTEP_A_K3_LO || step == `MW_LSTEP_A_F2_LO ||
      step == `MW_LSTEP_F_K2_LO || step == `MW_LSTEP_F_F1_LO || step == `MW_LSTEP_F_A_LO ||
      step == `MW_LSTEP_V_K1_LO || step == `MW_LSTEP_DLL_LO;
  wire high_step = step == `MW_LSTEP_A_K3_HI || step == `MW_LSTEP_A_F2_HI ||
      step == `MW_LSTEP_F_K2_HI || step == `MW_LSTEP_F_F1_HI || step == `MW_LSTEP_F_A_HI ||
      step == `MW_LSTEP_V_K1_HI || step == `MW_LSTEP_DLL_HI;

  reg signed [63:0] want_sum;
  reg signed [63:0] want_a;
  reg signed [63:0] want_f;
  reg signed [63:0] want_t;
  wire signed [63:0] want_step = want_t >>> 24;
  reg check_sum = 1'b0;
  reg check_a = 1'b0;
  reg check_f = 1'b0;
  reg check_d = 1'b0;

  always @(posedge clk) begin
    check_sum <= high_step;
    check_a   <= step == `MW_LSTEP_A_SAT;
    check_f   <= step == `MW_LSTEP_F_SAT;
    check_d   <= step == `MW_LSTEP_DLL_SPLIT;
    if (low_step) want_sum <= sum_now + addend_now;
    if (step == `MW_LSTEP_A_SAT) want_a <= (hand_off || to_wide) ? 64'sd0 : sat48(sum_now);
    if (step == `MW_LSTEP_F_SAT) want_f <= sat48(sum_now);
    if (step == `MW_LSTEP_DLL_SPLIT) want_t <= sum_now;
  end

  // the DLL product is d M with |d| <= 2^16 and M < 2^16
  always @(*) begin
    if (step == `MW_LSTEP_TAKE_DLL)
      assume (product <= 39'sd4294967296 && product >= -39'sd4294967296);
  end

  // every addition is exact, and the integrators take the saturated sum, so they never wrap
  always @(posedge clk) begin
    if (check_sum) assert (sum_now == want_sum);
    if (check_a) assert ({{16{out_a[47]}}, out_a} == want_a);
    if (check_f) assert ({{16{out_f[47]}}, out_f} == want_f);
    if (check_d) begin
      assert ($signed({{43{di[20]}}, di}) == want_step);
      assert ({40'd0, out_dfrac} == (want_t & 64'sh0000_0000_00FF_FFFF));
    end
  end

endmodule
