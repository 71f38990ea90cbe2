`include "mw_defs.vh"

module mw_track_channel #(
    parameter NCO_W = `MW_NCO_W,
    parameter CYC_W = `MW_CARR_CYC_W,
    parameter CHIP_W = `MW_CHIP_W,
    parameter TICK_W = `MW_TICK_W,
    parameter TICK_LO_W = 32,
    parameter ACC_W = `MW_ACC_W,
    parameter GEN_W = `MW_GEN_W,
    parameter TXC_W = `MW_STEP_W,
    parameter CODE_TICKS = `MW_TICKS_PER_MS,
    parameter [30:0] SEED = 31'h4d57_1111,
    parameter CMP_W = TICK_LO_W / 2,
    parameter SHIFT_LO_W = TICK_W / 2
) (
    input wire clk,
    input wire rst_n,

    input wire                  smp_valid,
    input wire                  smp_missed,
    input wire [           1:0] smp_data,
    input wire [     CMP_W-1:0] tick_lo_d1,
    input wire [TICK_W-1:CMP_W] tick_hi_d2,
    input wire                  epoch_stb,
    input wire                  enable,

    input wire [NCO_W-1:0] carr_aid,
    input wire [NCO_W-1:0] code_aid,
    input wire             code_carry,

    input wire                       start_load,
    input wire                       start_host,
    input wire [          NCO_W-1:0] start_carr,
    input wire [          NCO_W-1:0] start_code,
    input wire [         CHIP_W-1:0] start_chip,
    input wire [          NCO_W-1:0] start_frac,
    input wire [         TICK_W-1:0] start_tx_tick,
    input wire [         TICK_W-1:0] start_tick,
    input wire                       shift_valid,
    input wire [     SHIFT_LO_W-1:0] shift_lo_next,
    input wire [TICK_W-1:SHIFT_LO_W] shift_hi,

    input wire             upd_we,
    input wire [NCO_W-1:0] upd_carr,
    input wire [NCO_W-1:0] upd_code,

    input wire             txc_we,
    input wire [TXC_W-1:0] txc_ticks,

    output wire              m_code_req,
    output wire [CHIP_W-6:0] m_code_addr,
    input  wire              m_code_gnt,
    input  wire [      31:0] code_rdata,

    input  wire              dump_ack,
    output wire              dump_pending,
    output wire [ ACC_W-1:0] dump_ie,
    output wire [ ACC_W-1:0] dump_qe,
    output wire [ ACC_W-1:0] dump_ip,
    output wire [ ACC_W-1:0] dump_qp,
    output wire [ ACC_W-1:0] dump_il,
    output wire [ ACC_W-1:0] dump_ql,
    output wire [TICK_W-1:0] dump_tx_tick,
    output wire [ GEN_W-1:0] dump_gen,
    output wire              dump_first,
    output wire [ NCO_W-1:0] init_carr,
    output wire [ NCO_W-1:0] init_code,

    output wire              meas_valid,
    output wire [ GEN_W-1:0] meas_gen,
    output wire [CHIP_W-1:0] meas_chip,
    output wire [ NCO_W-1:0] meas_frac,
    output wire [TICK_W-1:0] meas_tx_tick,
    output wire [ CYC_W-1:0] meas_carr_cyc,
    output wire [ NCO_W-1:0] meas_carr_phase,
    output wire              meas_txc,

    output wire             running,
    output wire             lagged,
    output wire             waiting_host,
    output wire [GEN_W-1:0] gen,
    output wire             deadline_evt,
    output wire             overrun_evt
);

  localparam WORD_AW = CHIP_W - 5;
  localparam [11:0] CARR_DITHER_CENTRE = 12'hf01;
  localparam [13:0] CODE_DITHER_CENTRE = 14'h3e02;
  localparam [CHIP_W-1:0] LAST_CHIP = {{(CHIP_W - 1) {1'b1}}, 1'b0};
  localparam [TICK_W-1:0] CODE_TICKS_W = CODE_TICKS;
  localparam [WORD_AW-1:0] WORD_ONE = {{(WORD_AW - 1) {1'b0}}, 1'b1};
  localparam [CHIP_W-1:0] CHIP_ONE = {{(CHIP_W - 1) {1'b0}}, 1'b1};
  localparam [GEN_W-1:0] GEN_ONE = {{(GEN_W - 1) {1'b0}}, 1'b1};
  localparam [TICK_W-1:0] LATE_SINCE = 2;

  localparam [1:0] MODE_IDLE = 2'd0;
  localparam [1:0] MODE_WAIT = 2'd1;
  localparam [1:0] MODE_RUN = 2'd2;

  localparam [1:0] DEST_PREV = 2'd0;
  localparam [1:0] DEST_CUR = 2'd1;
  localparam [1:0] DEST_NEXT = 2'd2;

  // control state
  reg [1:0] mode_reg;
  reg host_reg;
  reg enable_reg;
  reg [GEN_W-1:0] gen_reg;
  reg [1:0] epochs_reg;
  reg first_reg;
  reg pend_valid_reg;
  reg txc_valid_reg;
  reg dump_pending_reg;
  reg deadline_evt_reg;
  reg overrun_evt_reg;
  reg meas_valid_reg;
  reg lagged_reg;
  reg stage2_reg;
  reg carr_step_reg;
  reg chip_step_reg;

  // nco state
  reg [NCO_W-1:0] carr_phase_reg;
  reg [CYC_W-1:0] carr_cyc_reg;
  reg carr_cyc_carry_reg;
  reg [NCO_W-1:0] code_frac_reg;
  reg [CHIP_W-1:0] chip_reg;
  reg [CHIP_W-1:0] chip_inc_reg;
  reg [TICK_W-1:0] tx_tick_reg;
  reg [NCO_W-1:0] carr_word_reg;
  reg [NCO_W-1:0] code_word_reg;
  reg [30:0] lfsr_reg;
  reg [11:0] carr_base_reg;
  reg [TICK_W-1:0] start_tick_reg;
  reg [NCO_W-1:0] init_carr_reg;
  reg [NCO_W-1:0] init_code_reg;

  reg [NCO_W-1:0] pend_carr_reg;
  reg [NCO_W-1:0] pend_code_reg;
  reg [TXC_W-1:0] txc_reg;

  // transmit-epoch tick of the next period, before any correction
  reg [TICK_W-1:0] tx_base_reg;

  // start tick comparison pipeline
  reg [CMP_W-1:0] tick_lo_d2_reg;
  reg start_due_reg;
  reg start_late_reg;

  // correlators
  reg [ACC_W-1:0] acc_reg[0:5];
  reg [3:0] prod_reg[0:5];
  reg [ACC_W-1:0] dump_acc_reg[0:5];
  reg [TICK_W-1:0] dump_tx_reg;
  reg [GEN_W-1:0] dump_gen_reg;
  reg dump_first_reg;

  reg [GEN_W-1:0] meas_gen_reg;
  reg [CHIP_W-1:0] meas_chip_reg;
  reg [NCO_W-1:0] meas_frac_reg;
  reg [TICK_W-1:0] meas_tx_reg;
  reg [CYC_W-1:0] meas_cyc_reg;
  reg [NCO_W-1:0] meas_phase_reg;
  reg txc_since_reg;
  reg meas_txc_reg;

  // code window and fetch
  reg [31:0] word_cur_reg;
  reg [31:0] word_next_reg;
  reg prev_last_reg;
  reg init_ready_reg;
  reg req_reg;
  reg [1:0] req_dest_reg;
  reg [WORD_AW-1:0] req_addr_reg;
  reg [WORD_AW-1:0] base_word_reg;
  reg rd_busy_reg;
  reg [1:0] rd_dest_reg;
  reg rd_drop_reg;

  // start condition: the tick three clocks back, plus three, against the start tick
  wire [TICK_W-1:0] since = {tick_hi_d2, tick_lo_d2_reg} - start_tick_reg;
  wire start_due = !since[TICK_W-1] || ((&since[TICK_W-1:2]) && (since[1:0] != 2'b00));

  // A start sample five clocks or more after the start tick comes after a
  // missed slot. The comparison tick is three clocks back, so five is two here.
  wire start_late = !since[TICK_W-1] && (since >= LATE_SINCE);

  wire enable_clear = enable_reg && !enable;
  wire gen_advance = enable_clear || (start_load && enable);
  wire start_now = (mode_reg == MODE_WAIT) && start_due_reg && init_ready_reg;
  wire advance = smp_valid && enable && !start_load && ((mode_reg == MODE_RUN) || start_now);

  // both NCOs advance in the first clock of a sample, the steps out of them
  // act in the second
  wire [NCO_W-1:0] carr_inc = carr_word_reg + carr_aid;
  wire [NCO_W:0] carr_sum = {1'b0, carr_phase_reg} + {1'b0, carr_inc};
  wire [NCO_W-1:0] code_inc = code_word_reg + code_aid + {{(NCO_W - 1) {1'b0}}, code_carry};
  wire [NCO_W:0] code_sum = {1'b0, code_frac_reg} + {1'b0, code_inc};

  // carrier table offset
  `include "mw_carr_offset.vh"

  // The index base is taken from the phase a clock late, off the sample path.
  // Samples are two clocks apart or more, so the phase has always settled.
  wire step_odd = carr_phase_reg[NCO_W-3];
  wire [8:0] phase_in_step = carr_phase_reg[NCO_W-4:NCO_W-12];
  wire [5:0] offset_magnitude = carr_offset_magnitude(step_odd ? ~phase_in_step : phase_in_step);
  wire [11:0] carr_offset = step_odd ? {6'b000000, offset_magnitude} :
      12'd0 - {6'b000000, offset_magnitude};
  always @(posedge clk) begin
    carr_base_reg <= carr_phase_reg[NCO_W-1:NCO_W-12] + carr_offset + CARR_DITHER_CENTRE;
  end

  // second clock of a sample
  wire at_last_chip = chip_reg == LAST_CHIP;
  wire chip_move = stage2_reg && chip_step_reg;
  wire code_epoch = chip_move && at_last_chip;

  // dither and carrier table index; both dithers are centred on zero
  // (2 d - 255 and 4 d - 510), so the replica has no mean lead on the ncos
  wire [7:0] carr_dither = lfsr_reg[7:0];
  wire [7:0] code_dither = lfsr_reg[23:16];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [11:0] carr_index_sum = carr_base_reg + {3'b000, carr_dither, 1'b0};

  // The code dither spans two samples, not one. The mean replica is then the
  // code smoothed by a two-sample box, whose null at half the sample rate
  // removes the image of the signal there from early minus late.
  wire [13:0] code_pos = {1'b0, code_frac_reg[NCO_W-1:NCO_W-13]} + {4'b0000, code_dither, 2'b00} +
      CODE_DITHER_CENTRE;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [2:0] carr_index = carr_index_sum[11:9];
  wire [1:0] half_chip = code_pos[13:12];

  // chip window
  wire [4:0] bit_index = chip_reg[4:0];
  wire [4:0] bit_prev = bit_index - 5'd1;
  wire [4:0] bit_next = bit_index + 5'd1;
  wire word_last = (bit_index == 5'd31) || at_last_chip;
  wire chip_prev = (bit_index == 5'd0) ? prev_last_reg : word_cur_reg[bit_prev];
  wire chip_cur = word_cur_reg[bit_index];
  wire chip_next = word_last ? word_next_reg[0] : word_cur_reg[bit_next];

  reg chip_early;
  reg chip_prompt;
  reg chip_late;
  always @(*) begin
    case (half_chip)
      2'd3: begin
        chip_early  = chip_cur;
        chip_prompt = chip_prev;
        chip_late   = chip_prev;
      end
      2'd0: begin
        chip_early  = chip_cur;
        chip_prompt = chip_cur;
        chip_late   = chip_prev;
      end
      2'd1: begin
        chip_early  = chip_next;
        chip_prompt = chip_cur;
        chip_late   = chip_cur;
      end
      default: begin
        chip_early  = chip_next;
        chip_prompt = chip_next;
        chip_late   = chip_cur;
      end
    endcase
  end

  // products: magnitudes 1, 2, 3 or 6 with a sign per accumulator
  wire cos_big = (carr_index == 3'd0) || (carr_index == 3'd3) || (carr_index == 3'd4) ||
      (carr_index == 3'd7);
  wire cos_neg = (carr_index >= 3'd2) && (carr_index <= 3'd5);
  wire sin_neg = carr_index[2];
  wire sample_neg = smp_data[1];
  wire [2:0] sample_mag = smp_data[0] ? 3'd3 : 3'd1;
  wire [3:0] mag_i = cos_big ? {sample_mag, 1'b0} : {1'b0, sample_mag};
  wire [3:0] mag_q = cos_big ? {1'b0, sample_mag} : {sample_mag, 1'b0};

  wire [5:0] prod_neg;
  assign prod_neg[0] = sample_neg ^ cos_neg ^ chip_early;
  assign prod_neg[1] = ~(sample_neg ^ sin_neg ^ chip_early);
  assign prod_neg[2] = sample_neg ^ cos_neg ^ chip_prompt;
  assign prod_neg[3] = ~(sample_neg ^ sin_neg ^ chip_prompt);
  assign prod_neg[4] = sample_neg ^ cos_neg ^ chip_late;
  assign prod_neg[5] = ~(sample_neg ^ sin_neg ^ chip_late);

  wire [6*ACC_W-1:0] acc_next;
  genvar g;
  generate
    for (g = 0; g < 6; g = g + 1) begin : g_acc
      wire [3:0] magnitude = (g % 2 == 0) ? mag_i : mag_q;
      wire [3:0] product = prod_neg[g] ? 4'd0 - magnitude : magnitude;
      assign acc_next[g*ACC_W+:ACC_W] = acc_reg[g] + {{(ACC_W - 4) {prod_reg[g][3]}}, prod_reg[g]};

      always @(posedge clk) begin
        if (advance) begin
          prod_reg[g] <= product;
        end
      end

      always @(posedge clk) begin
        if (start_load || code_epoch) begin
          acc_reg[g] <= {ACC_W{1'b0}};
        end else if (stage2_reg) begin
          acc_reg[g] <= acc_next[g*ACC_W+:ACC_W];
        end
      end

      always @(posedge clk) begin
        if (code_epoch) begin
          dump_acc_reg[g] <= acc_next[g*ACC_W+:ACC_W];
        end
      end
    end
  endgenerate

  // mode, generation and enable
  always @(posedge clk) begin
    if (!rst_n) begin
      mode_reg <= MODE_IDLE;
      host_reg <= 1'b0;
      enable_reg <= 1'b0;
      gen_reg <= {GEN_W{1'b0}};
      stage2_reg <= 1'b0;
    end else begin
      enable_reg <= enable;
      stage2_reg <= advance;
      if (!enable) begin
        mode_reg <= MODE_IDLE;
      end else if (start_load) begin
        mode_reg <= MODE_WAIT;
        host_reg <= start_host;
      end else if (advance) begin
        mode_reg <= MODE_RUN;
      end
      if (enable_clear || (start_load && enable)) begin
        gen_reg <= gen_reg + GEN_ONE;
      end
    end
  end

  // per-run flags, settled in the second clock of a sample
  always @(posedge clk) begin
    if (!rst_n) begin
      epochs_reg <= 2'd0;
      first_reg <= 1'b0;
      pend_valid_reg <= 1'b0;
      txc_valid_reg <= 1'b0;
      deadline_evt_reg <= 1'b0;
    end else begin
      deadline_evt_reg <= code_epoch && (epochs_reg != 2'd0) && !pend_valid_reg;
      if (!enable || start_load) begin
        epochs_reg <= 2'd0;
        first_reg <= start_load;
        pend_valid_reg <= 1'b0;
        txc_valid_reg <= 1'b0;
      end else begin
        if (code_epoch) begin
          first_reg <= 1'b0;
          if (epochs_reg != 2'd2) begin
            epochs_reg <= epochs_reg + 2'd1;
          end
        end
        if (upd_we) begin
          pend_valid_reg <= 1'b1;
        end else if (code_epoch) begin
          pend_valid_reg <= 1'b0;
        end
        if (txc_we) begin
          txc_valid_reg <= 1'b1;
        end else if (code_epoch) begin
          txc_valid_reg <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (upd_we) begin
      pend_carr_reg <= upd_carr;
      pend_code_reg <= upd_code;
    end
    if (txc_we) begin
      txc_reg <= txc_ticks;
    end
  end

  // the correction is added in the code epoch clock itself, so a command up to
  // the sample's own clock counts, as loop words do
  wire [TICK_W-1:0] txc_ext = {{(TICK_W - TXC_W) {txc_reg[TXC_W-1]}}, txc_reg};
  wire [TICK_W-1:0] tx_corr = txc_valid_reg ? txc_ext : {TICK_W{1'b0}};

  always @(posedge clk) begin
    tx_base_reg <= tx_tick_reg + CODE_TICKS_W;
  end

  // steps for the second clock
  always @(posedge clk) begin
    if (advance) begin
      carr_step_reg <= carr_sum[NCO_W];
      chip_step_reg <= code_sum[NCO_W];
    end
  end

  // start tick comparison
  always @(posedge clk) begin
    tick_lo_d2_reg <= tick_lo_d1;
    start_due_reg  <= start_due;
    start_late_reg <= start_late;
  end

  // The low half of a time step is added a clock ahead, to the start tick that
  // the register will hold by then, to keep the 48-bit add out of one clock.
  reg [SHIFT_LO_W:0] shift_lo_reg;
  wire [SHIFT_LO_W-1:0] shift_base_lo = start_load ? start_tick[SHIFT_LO_W-1:0] :
      shift_valid ? shift_lo_reg[SHIFT_LO_W-1:0] : start_tick_reg[SHIFT_LO_W-1:0];
  always @(posedge clk) begin
    shift_lo_reg <= {1'b0, shift_base_lo} + {1'b0, shift_lo_next};
  end

  // nco state
  always @(posedge clk) begin
    carr_cyc_carry_reg <= 1'b0;
    if (start_load) begin
      carr_phase_reg <= {NCO_W{1'b0}};
      carr_cyc_reg <= {CYC_W{1'b0}};
      code_frac_reg <= start_frac;
      chip_reg <= start_chip;
      chip_inc_reg <= (start_chip == LAST_CHIP) ? {CHIP_W{1'b0}} : start_chip + CHIP_ONE;
      tx_tick_reg <= start_tx_tick;
      carr_word_reg <= start_carr;
      code_word_reg <= start_code;
      init_carr_reg <= start_carr;
      init_code_reg <= start_code;
      start_tick_reg <= start_tick;
      lfsr_reg <= SEED;
    end else begin
      carr_cyc_reg <= carr_cyc_reg + {{(CYC_W - 1) {1'b0}}, carr_cyc_carry_reg};
      if (advance) begin
        carr_phase_reg <= carr_sum[NCO_W-1:0];
        code_frac_reg <= code_sum[NCO_W-1:0];
        lfsr_reg <= {lfsr_reg[29:0], lfsr_reg[30] ^ lfsr_reg[27]};
      end
      if (stage2_reg) begin
        carr_cyc_carry_reg <= carr_step_reg;
      end
      if (chip_move) begin
        chip_reg <= chip_inc_reg;
        chip_inc_reg <= (chip_inc_reg == LAST_CHIP) ? {CHIP_W{1'b0}} : chip_inc_reg + CHIP_ONE;
      end
      if (shift_valid) begin
        start_tick_reg <= {
          start_tick_reg[TICK_W-1:SHIFT_LO_W] + shift_hi + shift_lo_reg[SHIFT_LO_W],
          shift_lo_reg[SHIFT_LO_W-1:0]
        };
      end
      if (code_epoch) begin
        tx_tick_reg <= tx_base_reg + tx_corr;
        if (pend_valid_reg) begin
          carr_word_reg <= pend_carr_reg;
          code_word_reg <= pend_code_reg;
        end
      end
    end
  end

  // dump register
  always @(posedge clk) begin
    if (!rst_n) begin
      dump_pending_reg <= 1'b0;
      overrun_evt_reg  <= 1'b0;
    end else begin
      overrun_evt_reg <= code_epoch && dump_pending_reg && !dump_ack && !gen_advance;
      if (gen_advance) begin
        dump_pending_reg <= 1'b0;
      end else if (code_epoch) begin
        dump_pending_reg <= 1'b1;
      end else if (dump_ack) begin
        dump_pending_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (code_epoch) begin
      dump_tx_reg <= tx_tick_reg;
      dump_gen_reg <= gen_reg;
      dump_first_reg <= first_reg;
    end
  end

  // lagged by a missed sample or a late start sample, until the generation advances
  wire lag_missed = smp_missed && enable && !start_load &&
      ((mode_reg == MODE_RUN) || (mode_reg == MODE_WAIT));
  wire lag_start = advance && (mode_reg == MODE_WAIT) && start_late_reg;
  wire lag_mark = lag_missed || lag_start;

  always @(posedge clk) begin
    if (!rst_n) begin
      lagged_reg <= 1'b0;
    end else if (gen_advance) begin
      lagged_reg <= 1'b0;
    end else if (lag_mark) begin
      lagged_reg <= 1'b1;
    end
  end

  // epoch latch; a correction taken at a code epoch in the latch clock
  // belongs to the next latch, as the tick it moves does
  wire txc_taken = code_epoch && txc_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      meas_valid_reg <= 1'b0;
      meas_txc_reg   <= 1'b0;
      txc_since_reg  <= 1'b0;
    end else begin
      if (epoch_stb) begin
        meas_valid_reg <= advance && !lagged_reg && !lag_mark;
        meas_txc_reg   <= txc_since_reg;
      end
      if (!enable || start_load) begin
        txc_since_reg <= 1'b0;
      end else if (txc_taken) begin
        txc_since_reg <= 1'b1;
      end else if (epoch_stb) begin
        txc_since_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (epoch_stb) begin
      meas_gen_reg <= gen_reg;
      meas_chip_reg <= chip_reg;
      meas_frac_reg <= code_frac_reg;
      meas_tx_reg <= tx_tick_reg;
      meas_cyc_reg <= carr_cyc_reg + {{(CYC_W - 1) {1'b0}}, carr_cyc_carry_reg};
      meas_phase_reg <= carr_phase_reg;
    end
  end

  // code fetch: three words after a start, then one word ahead
  wire enter_word = chip_move && word_last;
  wire [WORD_AW-1:0] start_word = start_chip[CHIP_W-1:5];
  wire [WORD_AW-1:0] entered_word = chip_inc_reg[CHIP_W-1:5];

  always @(posedge clk) begin
    if (!rst_n) begin
      req_reg <= 1'b0;
      rd_busy_reg <= 1'b0;
      rd_drop_reg <= 1'b0;
      init_ready_reg <= 1'b0;
    end else begin
      rd_busy_reg <= m_code_gnt;
      rd_drop_reg <= m_code_gnt && (start_load || !enable);
      if (!enable) begin
        req_reg <= 1'b0;
        init_ready_reg <= 1'b0;
      end else if (start_load) begin
        req_reg <= 1'b1;
        init_ready_reg <= 1'b0;
      end else begin
        if (m_code_gnt && (req_dest_reg == DEST_NEXT)) begin
          req_reg <= 1'b0;
        end
        if (enter_word) begin
          req_reg <= 1'b1;
        end
        if (rd_busy_reg && !rd_drop_reg && (rd_dest_reg == DEST_NEXT)) begin
          init_ready_reg <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    rd_dest_reg <= req_dest_reg;
    if (start_load) begin
      req_dest_reg  <= DEST_PREV;
      req_addr_reg  <= start_word - WORD_ONE;
      base_word_reg <= start_word;
    end else if (enter_word) begin
      req_dest_reg <= DEST_NEXT;
      req_addr_reg <= entered_word + WORD_ONE;
    end else if (m_code_gnt && (req_dest_reg == DEST_PREV)) begin
      req_dest_reg <= DEST_CUR;
      req_addr_reg <= base_word_reg;
    end else if (m_code_gnt && (req_dest_reg == DEST_CUR)) begin
      req_dest_reg <= DEST_NEXT;
      req_addr_reg <= base_word_reg + WORD_ONE;
    end
  end

  always @(posedge clk) begin
    if (enter_word) begin
      word_cur_reg  <= word_next_reg;
      prev_last_reg <= chip_cur;
    end else if (rd_busy_reg && !rd_drop_reg && !start_load) begin
      case (rd_dest_reg)
        DEST_PREV:
        prev_last_reg <= (base_word_reg == {WORD_AW{1'b0}}) ? code_rdata[30] : code_rdata[31];
        DEST_CUR: word_cur_reg <= code_rdata;
        default: word_next_reg <= code_rdata;
      endcase
    end
  end

  // outputs
  assign m_code_req = req_reg;
  assign m_code_addr = req_addr_reg;

  assign dump_pending = dump_pending_reg;
  assign dump_ie = dump_acc_reg[0];
  assign dump_qe = dump_acc_reg[1];
  assign dump_ip = dump_acc_reg[2];
  assign dump_qp = dump_acc_reg[3];
  assign dump_il = dump_acc_reg[4];
  assign dump_ql = dump_acc_reg[5];
  assign dump_tx_tick = dump_tx_reg;
  assign dump_gen = dump_gen_reg;
  assign dump_first = dump_first_reg;
  assign init_carr = init_carr_reg;
  assign init_code = init_code_reg;

  assign meas_valid = meas_valid_reg;
  assign meas_gen = meas_gen_reg;
  assign meas_chip = meas_chip_reg;
  assign meas_frac = meas_frac_reg;
  assign meas_tx_tick = meas_tx_reg;
  assign meas_carr_cyc = meas_cyc_reg;
  assign meas_carr_phase = meas_phase_reg;
  assign meas_txc = meas_txc_reg;

  assign running = mode_reg == MODE_RUN;
  assign lagged = lagged_reg;
  assign waiting_host = (mode_reg == MODE_WAIT) && host_reg;
  assign gen = gen_reg;
  assign deadline_evt = deadline_evt_reg;
  assign overrun_evt = overrun_evt_reg;

endmodule
