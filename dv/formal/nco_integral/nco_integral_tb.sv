module nco_integral_tb (
    input wire clk,
    input wire rst_n,

    input wire        smp_valid,
    input wire        smp_missed,
    input wire [ 1:0] smp_data,
    input wire [ 3:0] tick_lo_d1,
    input wire [15:4] tick_hi_d2,
    input wire        epoch_stb,
    input wire        enable,

    input wire [13:0] carr_aid,
    input wire [13:0] code_aid,
    input wire        code_carry,

    input wire        start_load,
    input wire        start_host,
    input wire [13:0] start_carr,
    input wire [13:0] start_code,
    input wire [ 5:0] start_chip,
    input wire [13:0] start_frac,
    input wire [15:0] start_tx_tick,
    input wire [15:0] start_tick,
    input wire        shift_valid,
    input wire [ 7:0] shift_lo_next,
    input wire [15:8] shift_hi,

    input wire        upd_we,
    input wire [13:0] upd_carr,
    input wire [13:0] upd_code,
    input wire        txc_we,
    input wire [ 7:0] txc_ticks,

    input wire        code_gnt,
    input wire [31:0] code_rdata,
    input wire        dump_ack
);

  localparam NCO_W = 14;
  localparam CYC_W = 4;
  localparam CHIP_W = 6;
  localparam TICK_W = 16;
  localparam TXC_W = 8;
  localparam CHIPS = 63;
  localparam CODE_TICKS = 80 * CHIPS;
  localparam PERIOD = CHIPS * (1 << NCO_W);

  wire code_req;
  wire [CHIP_W-6:0] code_addr;
  wire dump_pending;
  wire overrun_evt;
  wire [TICK_W-1:0] dump_tx_tick;
  wire meas_valid;
  wire running;
  wire lagged;
  wire [CHIP_W-1:0] meas_chip;
  wire [NCO_W-1:0] meas_frac;
  wire [TICK_W-1:0] meas_tx_tick;
  wire [CYC_W-1:0] meas_carr_cyc;
  wire [NCO_W-1:0] meas_carr_phase;

  mw_track_channel #(
      .NCO_W     (NCO_W),
      .CYC_W     (CYC_W),
      .CHIP_W    (CHIP_W),
      .TICK_W    (TICK_W),
      .TICK_LO_W (8),
      .ACC_W     (8),
      .GEN_W     (4),
      .TXC_W     (TXC_W),
      .CODE_TICKS(CODE_TICKS),
      .SEED      (31'h4d57_1111)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .smp_valid      (smp_valid),
      .smp_missed     (smp_missed),
      .smp_data       (smp_data),
      .tick_lo_d1     (tick_lo_d1),
      .tick_hi_d2     (tick_hi_d2),
      .epoch_stb      (epoch_stb),
      .enable         (enable),
      .carr_aid       (carr_aid),
      .code_aid       (code_aid),
      .code_carry     (code_carry),
      .start_load     (start_load),
      .start_host     (start_host),
      .start_carr     (start_carr),
      .start_code     (start_code),
      .start_chip     (start_chip),
      .start_frac     (start_frac),
      .start_tx_tick  (start_tx_tick),
      .start_tick     (start_tick),
      .shift_valid    (shift_valid),
      .shift_lo_next  (shift_lo_next),
      .shift_hi       (shift_hi),
      .upd_we         (upd_we),
      .upd_carr       (upd_carr),
      .upd_code       (upd_code),
      .txc_we         (txc_we),
      .txc_ticks      (txc_ticks),
      .m_code_req     (code_req),
      .m_code_addr    (code_addr),
      .m_code_gnt     (code_gnt),
      .code_rdata     (code_rdata),
      .dump_ack       (dump_ack),
      .dump_pending   (dump_pending),
      .dump_ie        (),
      .dump_qe        (),
      .dump_ip        (),
      .dump_qp        (),
      .dump_il        (),
      .dump_ql        (),
      .dump_tx_tick   (dump_tx_tick),
      .dump_gen       (),
      .dump_first     (),
      .init_carr      (),
      .init_code      (),
      .meas_valid     (meas_valid),
      .meas_gen       (),
      .meas_chip      (meas_chip),
      .meas_frac      (meas_frac),
      .meas_tx_tick   (meas_tx_tick),
      .meas_carr_cyc  (meas_carr_cyc),
      .meas_carr_phase(meas_carr_phase),
      .running        (running),
      .lagged         (lagged),
      .waiting_host   (),
      .gen            (),
      .deadline_evt   (),
      .overrun_evt    (overrun_evt)
  );

  // environment of the bank
  reg smp_prev = 1'b0;
  always @(posedge clk) begin
    smp_prev <= smp_valid;
  end

  always @(*) begin
    assume (!start_load || enable);
    assume (start_chip < CHIPS);
    assume (!code_gnt || code_req);
    assume (!(smp_valid && smp_prev));
  end

  // generation steps: starts and enable clears
  reg started = 1'b0;
  reg enable_prev = 1'b0;
  always @(posedge clk) begin
    started <= 1'b1;
    enable_prev <= rst_n && enable;
  end
  wire gen_step = start_load || (enable_prev && !enable);

  // shadow integrators in wide arithmetic, one step per processed sample
  reg shadow_valid = 1'b0;
  reg [CYC_W+NCO_W-1:0] carr_integral;
  reg [31:0] code_integral;
  reg [TICK_W-1:0] tx_integral;
  reg [TICK_W-1:0] tx_before;
  reg [NCO_W-1:0] carr_word;
  reg [NCO_W-1:0] code_word;
  reg pend_valid;
  reg [NCO_W-1:0] pend_carr;
  reg [NCO_W-1:0] pend_code;
  reg txc_valid;
  reg [TXC_W-1:0] txc_value;
  reg wrap_reg = 1'b0;
  reg moved_reg = 1'b1;

  wire advance = dut.advance;
  wire settled = !dut.stage2_reg;
  wire [31:0] carr_step = (carr_word + carr_aid) % (1 << NCO_W);
  wire [31:0] code_step = (code_word + code_aid + code_carry) % (1 << NCO_W);
  wire [31:0] code_total = code_integral + code_step;
  wire code_wrap = advance && (code_total >= PERIOD);
  wire [TXC_W-1:0] txc_now = txc_we ? txc_ticks : txc_value;
  wire [31:0] txc_signed = (txc_we || txc_valid) ? {{(32 - TXC_W) {txc_now[TXC_W-1]}}, txc_now} : 32'd0;

  always @(posedge clk) begin
    if (!rst_n) begin
      shadow_valid <= 1'b0;
    end else if (start_load) begin
      shadow_valid <= 1'b1;
    end
    wrap_reg  <= code_wrap && !start_load;
    moved_reg <= !rst_n || start_load || dut.code_epoch;
  end

  always @(posedge clk) begin
    if (start_load) begin
      carr_integral <= 0;
      code_integral <= start_chip * (1 << NCO_W) + start_frac;
      tx_integral <= start_tx_tick;
      carr_word <= start_carr;
      code_word <= start_code;
    end else begin
      if (advance) begin
        carr_integral <= carr_integral + carr_step;
        code_integral <= code_wrap ? code_total - PERIOD : code_total;
        tx_before <= tx_integral;
        if (code_wrap) begin
          tx_integral <= tx_integral + CODE_TICKS + txc_signed;
        end
      end
      if (wrap_reg && pend_valid) begin
        carr_word <= pend_carr;
        code_word <= pend_code;
      end
    end
  end

  // pending words and corrections count up to the epoch sample's own clock
  always @(posedge clk) begin
    if (!rst_n) begin
      pend_valid <= 1'b0;
      txc_valid  <= 1'b0;
    end else begin
      if (!enable || start_load) begin
        pend_valid <= 1'b0;
        txc_valid  <= 1'b0;
      end else begin
        if (upd_we) begin
          pend_valid <= 1'b1;
        end else if (wrap_reg) begin
          pend_valid <= 1'b0;
        end
        if (txc_we) begin
          txc_valid <= 1'b1;
        end else if (wrap_reg) begin
          txc_valid <= 1'b0;
        end
      end
    end
    if (upd_we) begin
      pend_carr <= upd_carr;
      pend_code <= upd_code;
    end
    if (txc_we) begin
      txc_value <= txc_ticks;
    end
  end

  // start tick moved by every time step, the low part of a step a clock ahead
  reg [TICK_W-1:0] start_at;
  reg [TICK_W/2-1:0] shift_lo_prev;
  reg [3:0] tick_lo_prev;

  always @(posedge clk) begin
    shift_lo_prev <= shift_lo_next;
    tick_lo_prev  <= tick_lo_d1;
    if (start_load) begin
      start_at <= start_tick;
    end else if (shift_valid) begin
      start_at <= start_at + {shift_hi, shift_lo_prev};
    end
  end

  // The tick inputs lag the tick by one and two clocks, so the tick of the
  // next clock is three on from the one they give together. A start sample
  // five clocks or more after the start tick is late.
  wire [TICK_W-1:0] tick_next = {tick_hi_d2, tick_lo_prev} + 3;
  wire [TICK_W-1:0] start_lead = tick_next - start_at;
  reg start_late = 1'b0;

  always @(posedge clk) begin
    start_late <= start_lead >= 5;
  end

  // running or waiting, from a start until an enable clear
  reg active_model = 1'b0;

  always @(posedge clk) begin
    if (!rst_n || !enable) begin
      active_model <= 1'b0;
    end else if (start_load) begin
      active_model <= 1'b1;
    end
  end

  // lagged from a missed sample while running or waiting, or from a late
  // start sample, until a start or an enable clear
  reg lag_model = 1'b0;
  wire start_sample = advance && !running;
  wire lag_set = (smp_missed && active_model && enable && !start_load) ||
      (start_sample && start_late);

  always @(posedge clk) begin
    if (!rst_n || gen_step) begin
      lag_model <= 1'b0;
    end else if (lag_set) begin
      lag_model <= 1'b1;
    end
  end

  // measurements taken at the epoch sample and the last dump
  reg latch_check = 1'b0;
  reg latch_lagged = 1'b0;
  reg [CYC_W+NCO_W-1:0] latch_carr;
  reg [31:0] latch_code;
  reg [TICK_W-1:0] latch_tx;
  reg dump_check = 1'b0;
  reg drop_check = 1'b0;

  always @(posedge clk) begin
    latch_check <= rst_n && epoch_stb && advance && shadow_valid && !start_load && !lag_model &&
        !lag_set;
    latch_lagged <= rst_n && epoch_stb && shadow_valid && (lag_model || lag_set);
    latch_carr <= carr_integral;
    latch_code <= code_integral;
    latch_tx <= tx_integral;
    dump_check <= rst_n && dut.code_epoch && shadow_valid && !gen_step;
    drop_check <= rst_n && gen_step;
  end

  wire [ CYC_W-1:0] cycles_now = dut.carr_cyc_reg + dut.carr_cyc_carry_reg;
  wire [TICK_W-1:0] tx_base_expect = dut.tx_tick_reg + CODE_TICKS;

  always @(posedge clk) begin
    if (rst_n && shadow_valid && settled) begin
      // the phases are the integrals
      assert ({cycles_now, dut.carr_phase_reg} == carr_integral);
      assert (dut.chip_reg * (1 << NCO_W) + dut.code_frac_reg == code_integral);
      assert (dut.tx_tick_reg == tx_integral);

      // words in force and pending
      assert (dut.carr_word_reg == carr_word);
      assert (dut.code_word_reg == code_word);
      assert (dut.chip_inc_reg == ((dut.chip_reg == CHIPS - 1) ? 0 : dut.chip_reg + 1));
    end
    if (rst_n && shadow_valid) begin
      assert (dut.pend_valid_reg == pend_valid);
      assert (!pend_valid || (dut.pend_carr_reg == pend_carr && dut.pend_code_reg == pend_code));
      assert (dut.txc_valid_reg == txc_valid);
      assert (!txc_valid || dut.txc_reg == txc_value);
      assert (dut.code_epoch == wrap_reg);
      assert (moved_reg || dut.tx_base_reg == tx_base_expect);
    end

    // the same seen at the ports
    if (rst_n && latch_check) begin
      assert (meas_valid);
      assert ({meas_carr_cyc, meas_carr_phase} == latch_carr);
      assert (meas_chip * (1 << NCO_W) + meas_frac == latch_code);
      assert (meas_tx_tick == latch_tx);
    end
    if (rst_n && shadow_valid) begin
      assert (lagged == lag_model);
      assert (active_model == (running || dut.mode_reg == 2'd1));
      assert (dut.start_tick_reg == start_at);
    end
    if (rst_n && latch_lagged) begin
      assert (!meas_valid);
    end
    if (rst_n && dump_check) begin
      assert (dump_pending);
      assert (dump_tx_tick == tx_before);
    end

    // a dump of an ended generation is dropped, with no overrun
    if (started) assert (enable_prev == dut.enable_reg);
    if (rst_n && drop_check) begin
      assert (!dump_pending);
      assert (!overrun_evt);
    end
  end

endmodule
