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
  localparam HALF_W = 26;
  localparam [CNT_W-1:0] C_START = 7'd1;
  localparam [CNT_W-1:0] C_ROUND = 7'd2;
  localparam [CNT_W-1:0] C_LATE = 7'd60;
  localparam [CNT_W-1:0] C_POST = 7'd63;
  localparam [31:0] TICK_PS = 32'hbeeb_daf7;
  localparam [46:0] LATE_LIMIT = 47'd81844;
  localparam [HALF_W-1:0] TICKS_PER_HALF_MS = 26'd40920;

  // target intake and computation sequence
  reg                    busy_reg;
  reg                    armed_reg;
  reg  [      CNT_W-1:0] count_reg;
  reg  [ `MW_TICK_W-1:0] target_tick_reg;
  reg  [`MW_TFRAC_W-1:0] target_frac_reg;

  wire                   take = s_target_valid && !busy_reg && !armed_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg        <= 1'b0;
      count_reg       <= {CNT_W{1'b0}};
      target_tick_reg <= {`MW_TICK_W{1'b0}};
      target_frac_reg <= {`MW_TFRAC_W{1'b0}};
    end else if (take) begin
      busy_reg        <= 1'b1;
      count_reg       <= C_START;
      target_tick_reg <= s_target_tick;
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
  wire                  round_up = target_frac_reg[`MW_TFRAC_W-1];
  reg  [`MW_TICK_W-1:0] edge_reg;
  reg  [`MW_TICK_W-1:0] before_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      edge_reg   <= {`MW_TICK_W{1'b0}};
      before_reg <= {`MW_TICK_W{1'b0}};
    end else if (busy_reg && (count_reg == C_START)) begin
      edge_reg   <= target_tick_reg + {{(`MW_TICK_W - 1) {1'b0}}, round_up};
      before_reg <= target_tick_reg - {{(`MW_TICK_W - 1) {1'b0}}, !round_up};
    end
  end

  // correction in ps: frac read as signed times the tick length, rounded
  // half away from zero
  reg  [       PROD_W-1:0] product_reg;
  reg  [`MW_CORR_PS_W-1:0] ps_reg;
  wire [       PROD_W-1:0] product = $signed(target_frac_reg) * $signed({1'b0, TICK_PS});
  wire                     ps_negative = product_reg[PROD_W-1];
  wire                     ps_half = product_reg[65];
  wire                     ps_rest = |product_reg[64:0];
  wire                     ps_up = ps_negative ? (ps_half && ps_rest) : ps_half;

  always @(posedge clk) begin
    if (!rst_n) begin
      product_reg <= {PROD_W{1'b0}};
      ps_reg      <= {`MW_CORR_PS_W{1'b0}};
    end else if (busy_reg) begin
      if (count_reg == C_START) begin
        product_reg <= product;
      end
      if (count_reg == C_ROUND) begin
        ps_reg <= product_reg[81:66] + {15'd0, ps_up};
      end
    end
  end

  // lateness against T
  reg  [`MW_TICK_W-1:0] ahead_reg;
  wire                  late = ahead_reg[`MW_TICK_W-1] || (ahead_reg[`MW_TICK_W-2:0] < LATE_LIMIT);

  always @(posedge clk) begin
    if (!rst_n) begin
      ahead_reg <= {`MW_TICK_W{1'b0}};
    end else if (busy_reg && (count_reg == C_LATE)) begin
      ahead_reg <= edge_reg - tick;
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
        edge_tick_reg <= edge_reg;
        fire_tick_reg <= before_reg;
      end
    end
  end

  reg pps_reg;
  reg edge_stb_reg;
  reg [`MW_WIDTH_W-1:0] width_count_reg;
  reg [31:0] pps_count_reg;

  // width and half period; the period copied at the edge reaches the
  // limit three clocks after it, long before any width of 4 or more ends
  reg [HALF_W-1:0] half_period_reg;
  reg [HALF_W-1:0] half_left_reg;
  reg [`MW_WIDTH_W-1:0] width_min_reg;
  reg [2:0] since_edge_reg;
  wire [`MW_WIDTH_W-1:0] width_min1 = (act_width == {`MW_WIDTH_W{1'b0}}) ? {{(`MW_WIDTH_W - 1) {1'b0}}, 1'b1} : act_width;
  wire                   width_cut = since_edge_reg[2] &&
      ({{(HALF_W - `MW_WIDTH_W) {1'b0}}, width_count_reg} > half_left_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      half_period_reg <= 26'd40920000;
      half_left_reg   <= 26'd40919996;
      width_min_reg   <= `MW_RST_WIDTH;
      since_edge_reg  <= 3'd0;
    end else begin
      half_period_reg <= {{(HALF_W - `MW_PERIOD_MS_W) {1'b0}}, act_period_ms} * TICKS_PER_HALF_MS;
      half_left_reg   <= half_period_reg - 26'd4;
      width_min_reg   <= width_min1;
      since_edge_reg  <= {since_edge_reg[1:0], edge_stb_reg};
    end
  end

  // edge and pin
  wire fire = armed_reg && (tick == fire_tick_reg);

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
        width_count_reg <= width_min_reg - {{(`MW_WIDTH_W - 1) {1'b0}}, 1'b1};
      end else if (pps_reg) begin
        if (width_count_reg == {`MW_WIDTH_W{1'b0}}) begin
          pps_reg <= 1'b0;
        end else if (width_cut) begin
          width_count_reg <= half_left_reg[`MW_WIDTH_W-1:0] - {{(`MW_WIDTH_W - 1) {1'b0}}, 1'b1};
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
