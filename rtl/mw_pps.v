`include "mw_defs.vh"

module mw_pps (
    input wire                  clk,
    input wire                  rst_n,
    input wire [`MW_TICK_W-1:0] tick,

    input wire                   s_target_valid,
    input wire [ `MW_TICK_W-1:0] s_target_tick,
    input wire [`MW_TFRAC_W-1:0] s_target_frac,

    input wire [`MW_WIDTH_W-1:0] act_width,
    input wire [`MW_PERIOD_MS_W-1:0] act_period_ms,

    output wire                     pps,
    output wire                     edge_stb,
    output wire                     corr_evt,
    output wire [`MW_CORR_PS_W-1:0] corr_ps,
    output wire [   `MW_TICK_W-1:0] edge_tick,
    output wire                     late_evt,
    output wire [             31:0] pps_count
);

  localparam CNT_W = 7;
  localparam PROD_W = 82;
  localparam HALF_PROD_W = 66;
  localparam HALF_W = 26;
  localparam [CNT_W-1:0] C_START = 7'd1;
  localparam [CNT_W-1:0] C_EDGE_HI = 7'd2;
  localparam [CNT_W-1:0] C_JOIN = 7'd50;
  localparam [CNT_W-1:0] C_ROUND = 7'd54;
  localparam [CNT_W-1:0] C_TICK_SNAP = 7'd60;
  localparam [CNT_W-1:0] C_LATE_LO = 7'd61;
  localparam [CNT_W-1:0] C_LATE_HI = 7'd62;
  localparam [CNT_W-1:0] C_POST = 7'd63;
  localparam [31:0] TICK_PS = 32'hbeeb_daf7;
  localparam [31:0] LATE_LIMIT = 32'd81844;
  localparam [HALF_W-1:0] TICKS_PER_HALF_MS = 26'd40920;

  // target intake and computation sequence
  reg                    busy_reg;
  reg                    armed_reg;
  reg  [      CNT_W-1:0] count_reg;
  reg  [           31:0] target_lo_reg;
  reg  [           15:0] target_hi_reg;
  reg  [`MW_TFRAC_W-1:0] target_frac_reg;

  wire                   take = s_target_valid && !busy_reg && !armed_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg        <= 1'b0;
      count_reg       <= {CNT_W{1'b0}};
      target_lo_reg   <= 32'd0;
      target_hi_reg   <= 16'd0;
      target_frac_reg <= {`MW_TFRAC_W{1'b0}};
    end else if (take) begin
      busy_reg        <= 1'b1;
      count_reg       <= C_START;
      target_lo_reg   <= s_target_tick[31:0];
      target_hi_reg   <= s_target_tick[47:32];
      target_frac_reg <= s_target_frac;
    end else if (busy_reg) begin
      if (count_reg == C_POST) begin
        busy_reg  <= 1'b0;
        count_reg <= {CNT_W{1'b0}};
      end else begin
        count_reg <= count_reg + 7'd1;
      end
    end
  end

  // edge tick and the tick before it
  wire        round_up = target_frac_reg[`MW_TFRAC_W-1];
  reg  [31:0] edge_lo_reg;
  reg  [15:0] edge_hi_reg;
  reg         edge_carry_reg;
  reg  [31:0] before_lo_reg;
  reg  [15:0] before_hi_reg;
  reg         before_borrow_reg;
  wire [32:0] edge_lo_sum = {1'b0, target_lo_reg} + {32'd0, round_up};
  wire [32:0] before_lo_sum = {1'b0, target_lo_reg} - {32'd0, !round_up};

  always @(posedge clk) begin
    if (!rst_n) begin
      edge_lo_reg       <= 32'd0;
      edge_hi_reg       <= 16'd0;
      edge_carry_reg    <= 1'b0;
      before_lo_reg     <= 32'd0;
      before_hi_reg     <= 16'd0;
      before_borrow_reg <= 1'b0;
    end else if (busy_reg) begin
      if (count_reg == C_START) begin
        edge_lo_reg       <= edge_lo_sum[31:0];
        edge_carry_reg    <= edge_lo_sum[32];
        before_lo_reg     <= before_lo_sum[31:0];
        before_borrow_reg <= before_lo_sum[32];
      end
      if (count_reg == C_EDGE_HI) begin
        edge_hi_reg   <= target_hi_reg + {15'd0, edge_carry_reg};
        before_hi_reg <= target_hi_reg - {15'd0, before_borrow_reg};
      end
    end
  end

  // correction in ps: frac read as signed times the tick length, with the
  // constant split in 16-bit halves to keep each serial add short
  wire [HALF_PROD_W-1:0] product_lo;
  wire [HALF_PROD_W-1:0] product_hi;
  wire                   mul_start = busy_reg && (count_reg == C_START);

  mw_timebase_mul #(
      .A_W     (17),
      .B_W     (`MW_TFRAC_W),
      .B_SIGNED(1)
  ) u_mul_ps_lo (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (mul_start),
      .a      ({1'b0, TICK_PS[15:0]}),
      .b      (target_frac_reg),
      .product(product_lo)
  );

  mw_timebase_mul #(
      .A_W     (17),
      .B_W     (`MW_TFRAC_W),
      .B_SIGNED(1)
  ) u_mul_ps_hi (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (mul_start),
      .a      ({1'b0, TICK_PS[31:16]}),
      .b      (target_frac_reg),
      .product(product_hi)
  );

  // halves joined one 32-bit limb a clock, shifted down so the adder reads
  // its operands straight from registers; the limb sum is a carry-select
  // pair of 16-bit halves, held apart with keep
  reg [95:0] join_x_reg;
  reg [95:0] join_y_reg;
  reg [PROD_W-1:0] product_reg;
  reg join_carry_reg;
  wire join_load = busy_reg && (count_reg == C_JOIN);
  wire join_active = busy_reg && (count_reg > C_JOIN) && (count_reg < C_ROUND);
  wire [1:0] join_index = count_reg[1:0] - C_JOIN[1:0] - 2'd1;
  (* keep *)
  wire [16:0] join_low = {1'b0, join_x_reg[15:0]} + {1'b0, join_y_reg[15:0]} + {16'd0, join_carry_reg};
  (* keep *)
  wire [16:0] join_high0 = {1'b0, join_x_reg[31:16]} + {1'b0, join_y_reg[31:16]};
  (* keep *)
  wire [16:0] join_high1 = {1'b0, join_x_reg[31:16]} + {1'b0, join_y_reg[31:16]} + 17'd1;
  wire [32:0] join_sum = {join_low[16] ? join_high1 : join_high0, join_low[15:0]};

  always @(posedge clk) begin
    if (!rst_n) begin
      join_x_reg     <= 96'd0;
      join_y_reg     <= 96'd0;
      product_reg    <= {PROD_W{1'b0}};
      join_carry_reg <= 1'b0;
    end else if (join_load) begin
      join_x_reg     <= {{(96 - HALF_PROD_W) {product_lo[HALF_PROD_W-1]}}, product_lo};
      join_y_reg     <= {{(80 - HALF_PROD_W) {product_hi[HALF_PROD_W-1]}}, product_hi, 16'd0};
      join_carry_reg <= 1'b0;
    end else if (join_active) begin
      join_x_reg     <= {32'd0, join_x_reg[95:32]};
      join_y_reg     <= {32'd0, join_y_reg[95:32]};
      join_carry_reg <= join_sum[32];
      case (join_index)
        2'd0: product_reg[31:0] <= join_sum[31:0];
        2'd1: product_reg[63:32] <= join_sum[31:0];
        default: product_reg[PROD_W-1:64] <= join_sum[PROD_W-65:0];
      endcase
    end
  end

  reg  [`MW_CORR_PS_W-1:0] ps_reg;
  wire                     ps_negative = product_reg[PROD_W-1];
  wire                     ps_half = product_reg[65];
  wire                     ps_rest = |product_reg[64:0];
  wire                     ps_up = ps_negative ? (ps_half && ps_rest) : ps_half;

  always @(posedge clk) begin
    if (!rst_n) begin
      ps_reg <= {`MW_CORR_PS_W{1'b0}};
    end else if (busy_reg && (count_reg == C_ROUND)) begin
      ps_reg <= product_reg[81:66] + {15'd0, ps_up};
    end
  end

  // lateness against T, two limbs
  reg  [31:0] ahead_lo_reg;
  reg         ahead_borrow_reg;
  reg  [47:0] tick_snap_reg;
  reg  [15:0] ahead_hi_reg;
  (* keep *)
  wire [16:0] ahead_low = {1'b0, edge_lo_reg[15:0]} - {1'b0, tick_snap_reg[15:0]};
  (* keep *)
  wire [16:0] ahead_high0 = {1'b0, edge_lo_reg[31:16]} - {1'b0, tick_snap_reg[31:16]};
  (* keep *)
  wire [16:0] ahead_high1 = {1'b0, edge_lo_reg[31:16]} - {1'b0, tick_snap_reg[31:16]} - 17'd1;
  wire [32:0] ahead_lo_sum = {ahead_low[16] ? ahead_high1 : ahead_high0, ahead_low[15:0]};
  wire        late = ahead_hi_reg[15] || ((ahead_hi_reg == 16'd0) && (ahead_lo_reg < LATE_LIMIT));

  always @(posedge clk) begin
    if (!rst_n) begin
      ahead_lo_reg     <= 32'd0;
      ahead_borrow_reg <= 1'b0;
      tick_snap_reg    <= 48'd0;
      ahead_hi_reg     <= 16'd0;
    end else if (busy_reg) begin
      if (count_reg == C_TICK_SNAP) begin
        tick_snap_reg <= tick;
      end
      if (count_reg == C_LATE_LO) begin
        ahead_lo_reg     <= ahead_lo_sum[31:0];
        ahead_borrow_reg <= ahead_lo_sum[32];
      end
      if (count_reg == C_LATE_HI) begin
        ahead_hi_reg <= edge_hi_reg - tick_snap_reg[47:32] - {15'd0, ahead_borrow_reg};
      end
    end
  end

  // posting
  reg                      corr_evt_reg;
  reg                      late_evt_reg;
  reg  [`MW_CORR_PS_W-1:0] corr_ps_reg;
  reg  [   `MW_TICK_W-1:0] edge_tick_reg;
  reg  [   `MW_TICK_W-1:0] fire_tick_reg;
  wire                     post = busy_reg && (count_reg == C_POST);

  always @(posedge clk) begin
    if (!rst_n) begin
      corr_evt_reg  <= 1'b0;
      late_evt_reg  <= 1'b0;
      corr_ps_reg   <= {`MW_CORR_PS_W{1'b0}};
      edge_tick_reg <= {`MW_TICK_W{1'b0}};
      fire_tick_reg <= {`MW_TICK_W{1'b0}};
    end else begin
      corr_evt_reg <= post;
      late_evt_reg <= post && late;
      if (post) begin
        corr_ps_reg   <= ps_reg;
        edge_tick_reg <= {edge_hi_reg, edge_lo_reg};
        fire_tick_reg <= {before_hi_reg, before_lo_reg};
      end
    end
  end

  // width limit, settled long before any edge
  reg [HALF_W-1:0] half_period_reg;
  reg [`MW_WIDTH_W-1:0] width_limit_reg;
  wire [`MW_WIDTH_W-1:0] width_min1 = (act_width == {`MW_WIDTH_W{1'b0}}) ? {{(`MW_WIDTH_W - 1) {1'b0}}, 1'b1} : act_width;
  wire [HALF_W-1:0] width_ext = {{(HALF_W - `MW_WIDTH_W) {1'b0}}, width_min1};

  always @(posedge clk) begin
    if (!rst_n) begin
      half_period_reg <= 26'd40920000;
      width_limit_reg <= `MW_RST_WIDTH;
    end else begin
      half_period_reg <= {{(HALF_W - `MW_PERIOD_MS_W) {1'b0}}, act_period_ms} * TICKS_PER_HALF_MS;
      width_limit_reg <= (width_ext > half_period_reg) ? half_period_reg[`MW_WIDTH_W-1:0] : width_min1;
    end
  end

  // edge and pin
  reg                    pps_reg;
  reg                    edge_stb_reg;
  reg  [`MW_WIDTH_W-1:0] width_count_reg;
  reg  [           31:0] pps_count_reg;
  wire                   fire = armed_reg && (tick == fire_tick_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      armed_reg       <= 1'b0;
      pps_reg         <= 1'b0;
      edge_stb_reg    <= 1'b0;
      width_count_reg <= {`MW_WIDTH_W{1'b0}};
      pps_count_reg   <= 32'd0;
    end else begin
      edge_stb_reg <= fire;
      if (edge_stb_reg) begin
        pps_count_reg <= pps_count_reg + 32'd1;
      end
      if (post) begin
        armed_reg <= 1'b1;
      end else if (fire) begin
        armed_reg <= 1'b0;
      end
      if (fire) begin
        pps_reg         <= 1'b1;
        width_count_reg <= width_limit_reg - {{(`MW_WIDTH_W - 1) {1'b0}}, 1'b1};
      end else if (pps_reg) begin
        if (width_count_reg == {`MW_WIDTH_W{1'b0}}) begin
          pps_reg <= 1'b0;
        end else begin
          width_count_reg <= width_count_reg - {{(`MW_WIDTH_W - 1) {1'b0}}, 1'b1};
        end
      end
    end
  end

  assign pps = pps_reg;
  assign edge_stb = edge_stb_reg;
  assign corr_evt = corr_evt_reg;
  assign late_evt = late_evt_reg;
  assign corr_ps = corr_ps_reg;
  assign edge_tick = edge_tick_reg;
  assign pps_count = pps_count_reg;

endmodule
