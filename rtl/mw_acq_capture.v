`include "mw_defs.vh"

module mw_acq_capture #(
    parameter MS = `MW_ACQ_MS
) (
    input wire clk,
    input wire rst_n,

    input wire                  smp_valid,
    input wire [           1:0] smp_data,
    input wire [`MW_TICK_W-1:0] tick,

    input wire                 aid_valid,
    input wire [`MW_NCO_W-1:0] carr_aid,
    input wire [`MW_NCO_W-1:0] code_aid,

    input wire cap_req,
    input wire abort,

    output wire       fe_valid,
    output wire       fe_first,
    output wire [1:0] fe_data,

    input wire                     dec_valid,
    input wire [`MW_ACQ_SMP_W-1:0] dec_i,
    input wire [`MW_ACQ_SMP_W-1:0] dec_q,

    output wire                           ram_we,
    output wire [    `MW_ACQ_CAPT_AW-1:0] ram_addr,
    output wire [`MW_ACQ_CAPT_WORD_W-1:0] ram_wdata,

    output wire                       cap_busy,
    output wire                       cap_done,
    output wire [     `MW_TICK_W-1:0] cap_tick,
    output wire [      `MW_NCO_W-1:0] cap_carr_aid,
    output wire [      `MW_NCO_W-1:0] cap_code_aid,
    output wire [`MW_ACQ_COUNT_W-1:0] smp_count,
    output wire [`MW_ACQ_COUNT_W-1:0] cap_start_count,
    output wire                       off_cadence
);

  localparam AW = `MW_ACQ_CAPT_AW;
  localparam WW = `MW_ACQ_CAPT_WORD_W;
  localparam CW = `MW_ACQ_COUNT_W;
  localparam DEC_W = AW + 3;
  localparam FEED_W = DEC_W + 3;
  localparam integer SAMPLES = `MW_ACQ_MS_SAMPLES * MS;
  localparam integer INPUTS = SAMPLES * `MW_ACQ_DECIM;
  localparam integer SAMPLE_MAX = SAMPLES - 1;
  localparam integer INPUT_MAX = INPUTS - 1;
  localparam [DEC_W-1:0] LAST_SAMPLE = SAMPLE_MAX[DEC_W-1:0];
  localparam [FEED_W-1:0] LAST_INPUT = INPUT_MAX[FEED_W-1:0];
  localparam SPACE_W = 3;
  localparam integer CLOCKS_PER_SAMPLE = `MW_CLKS_PER_SAMPLE;
  localparam [SPACE_W-1:0] SPACE_NOMINAL = CLOCKS_PER_SAMPLE[SPACE_W-1:0];
  localparam [SPACE_W-1:0] SPACE_MAX = {SPACE_W{1'b1}};

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_ARMED = 2'd1;
  localparam [1:0] ST_FEED = 2'd2;
  localparam [1:0] ST_DRAIN = 2'd3;

  reg [1:0] state_reg;
  reg [FEED_W-1:0] feed_count_reg;
  reg [DEC_W-1:0] dec_index_reg;
  reg [WW-1:0] word_reg;
  reg ram_we_reg;
  reg [AW-1:0] ram_addr_reg;
  reg last_write_reg;
  reg cap_done_reg;

  reg [CW-1:0] count_reg;
  reg [CW-1:0] start_count_reg;
  reg [`MW_TICK_W-1:0] cap_tick_reg;
  reg [`MW_NCO_W-1:0] carr_aid_reg;
  reg [`MW_NCO_W-1:0] code_aid_reg;
  reg [`MW_NCO_W-1:0] cap_carr_aid_reg;
  reg [`MW_NCO_W-1:0] cap_code_aid_reg;
  reg [SPACE_W-1:0] space_reg;

  // samples to the front end
  wire feeding = (state_reg == ST_ARMED) || (state_reg == ST_FEED);
  wire take = smp_valid && feeding && !abort;
  wire take_first = take && (state_reg == ST_ARMED);
  wire feed_last = take && (state_reg == ST_FEED) && (feed_count_reg == LAST_INPUT);

  // decimated samples to the capture words; a sum still in the front end at an
  // abort arrives before the next capture feeds, so it is dropped here
  wire dec_take = dec_valid && ((state_reg == ST_FEED) || (state_reg == ST_DRAIN)) && !abort;
  wire [2:0] dec_byte = dec_index_reg[2:0];
  wire dec_last = dec_index_reg == LAST_SAMPLE;

  // sample counter
  wire [CW-1:0] count = take_first ? {CW{1'b0}} : count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= ST_IDLE;
      feed_count_reg <= {FEED_W{1'b0}};
      dec_index_reg  <= {DEC_W{1'b0}};
      ram_we_reg     <= 1'b0;
      ram_addr_reg   <= {AW{1'b0}};
      last_write_reg <= 1'b0;
      cap_done_reg   <= 1'b0;
    end else begin
      cap_done_reg <= 1'b0;
      if (abort) begin
        state_reg <= ST_IDLE;
      end else begin
        case (state_reg)
          ST_IDLE: begin
            if (cap_req) begin
              state_reg <= ST_ARMED;
            end
          end
          ST_ARMED: begin
            if (smp_valid) begin
              state_reg <= ST_FEED;
            end
          end
          ST_FEED: begin
            if (feed_last) begin
              state_reg <= ST_DRAIN;
            end
          end
          default: begin
            if (last_write_reg) begin
              state_reg    <= ST_IDLE;
              cap_done_reg <= 1'b1;
            end
          end
        endcase
      end

      if (take) begin
        feed_count_reg <= take_first ? {{(FEED_W - 1) {1'b0}}, 1'b1} : feed_count_reg + 1'b1;
      end

      if (take_first) begin
        dec_index_reg <= {DEC_W{1'b0}};
      end else if (dec_take) begin
        dec_index_reg <= dec_index_reg + 1'b1;
      end
      ram_we_reg     <= dec_take && ((dec_byte == 3'd7) || dec_last);
      last_write_reg <= dec_take && dec_last;
      if (dec_take) begin
        ram_addr_reg <= dec_index_reg[DEC_W-1:3];
      end
    end
  end

  // a word is cleared by its first byte, so the tail of a partial word stays zero
  always @(posedge clk) begin
    if (dec_take) begin
      if (dec_byte == 3'd0) begin
        word_reg <= {{(WW - 8) {1'b0}}, dec_q, dec_i};
      end else begin
        word_reg[8*dec_byte+:8] <= {dec_q, dec_i};
      end
    end
  end

  // first sample: tick, aids in force, counter restart
  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg        <= {CW{1'b0}};
      start_count_reg  <= {CW{1'b0}};
      cap_tick_reg     <= {`MW_TICK_W{1'b0}};
      carr_aid_reg     <= {`MW_NCO_W{1'b0}};
      code_aid_reg     <= {`MW_NCO_W{1'b0}};
      cap_carr_aid_reg <= {`MW_NCO_W{1'b0}};
      cap_code_aid_reg <= {`MW_NCO_W{1'b0}};
    end else begin
      if (smp_valid) begin
        count_reg <= count + 1'b1;
      end
      if (aid_valid) begin
        carr_aid_reg <= carr_aid;
        code_aid_reg <= code_aid;
      end
      if (take_first) begin
        start_count_reg  <= count_reg;
        cap_tick_reg     <= tick;
        cap_carr_aid_reg <= carr_aid_reg;
        cap_code_aid_reg <= code_aid_reg;
      end
    end
  end

  // clocks since the last sample, saturating; reset leaves it saturated, so the
  // first sample after reset, with none before it, is off cadence
  always @(posedge clk) begin
    if (!rst_n) begin
      space_reg <= SPACE_MAX;
    end else if (smp_valid) begin
      space_reg <= {{(SPACE_W - 1) {1'b0}}, 1'b1};
    end else if (space_reg != SPACE_MAX) begin
      space_reg <= space_reg + 1'b1;
    end
  end

  assign fe_valid = take;
  assign fe_first = take_first;
  assign fe_data = smp_data;

  assign ram_we = ram_we_reg;
  assign ram_addr = ram_addr_reg;
  assign ram_wdata = word_reg;

  assign cap_busy = state_reg != ST_IDLE;
  assign cap_done = cap_done_reg;
  assign cap_tick = cap_tick_reg;
  assign cap_carr_aid = cap_carr_aid_reg;
  assign cap_code_aid = cap_code_aid_reg;
  assign smp_count = count;
  assign cap_start_count = start_count_reg;
  assign off_cadence = smp_valid && (space_reg != SPACE_NOMINAL);

endmodule
