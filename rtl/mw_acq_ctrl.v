`include "mw_defs.vh"

module mw_acq_ctrl #(
    parameter GROUPS = `MW_ACQ_GROUPS,
    parameter BINS   = `MW_ACQ_BINS
) (
    input wire clk,
    input wire rst_n,

    input wire                  smp_valid,
    input wire [`MW_TICK_W-1:0] tick,
    input wire                  tstep_stb,
    input wire [`MW_STEP_W-1:0] tstep_ticks,

    input wire                         acq_start,
    input wire                         acq_abort,
    input wire [                  3:0] cfg_ch,
    input wire [  `MW_ACQ_SCALE_W-1:0] cfg_scale,
    input wire [`MW_ACQ_ATTEMPT_W-1:0] cfg_attempts,
    input wire                         cfg_handover,
    input wire [                 31:0] cfg_if,
    input wire [                 31:0] cfg_dopp,
    input wire [ `MW_ACQ_THRESH_W-1:0] cfg_ratio,
    input wire [ `MW_ACQ_THRESH_W-1:0] cfg_dwell,

    input wire [`MW_NCH-1:0] ch_enable,
    input wire               host_start_valid,
    input wire [        3:0] host_start_ch,
    input wire               host_code_wr,
    input wire [        3:0] host_code_ch,

    output wire                       abort,
    output wire [               31:0] run_if,
    output wire [`MW_ACQ_SCALE_W-1:0] run_scale,

    output wire                       cap_req,
    input  wire                       cap_done,
    input  wire [     `MW_TICK_W-1:0] cap_tick,
    input  wire [`MW_ACQ_COUNT_W-1:0] cap_start_count,
    input  wire [`MW_ACQ_COUNT_W-1:0] smp_count,
    input  wire                       off_cadence,

    output wire       code_load,
    output wire [3:0] code_ch,
    input  wire       code_ready,

    output wire                       m_pass_valid,
    input  wire                       m_pass_ready,
    output wire [`MW_ACQ_PHASE_W-1:0] m_pass_k0,
    output wire [               31:0] m_pass_word,
    output wire [  `MW_ACQ_BIN_W-1:0] m_pass_tag,
    output wire                       m_pass_first,
    output wire                       m_pass_last,
    output wire                       m_pass_main,
    input  wire                       search_busy,

    output wire                       noise_clear,
    input  wire                       m_max_valid,
    input  wire [  `MW_ACQ_TAP_W-1:0] m_max_tap,
    input  wire [  `MW_ACQ_PHASE_W:0] m_max_phase,
    input  wire [ `MW_ACQ_CELL_W-1:0] m_max_value,
    input  wire [  `MW_ACQ_BIN_W-1:0] m_max_tag,
    input  wire                       m_max_main,
    input  wire                       m_max_end,
    input  wire [`MW_ACQ_NOISE_W-1:0] noise_sum,
    input  wire                       noncoh_busy,

    output wire                       peak_clear,
    input  wire                       peak_done,
    input  wire [ `MW_ACQ_CELL_W-1:0] peak_value,
    input  wire [`MW_ACQ_PHASE_W-1:0] peak_phase,
    input  wire [  `MW_ACQ_BIN_W-1:0] peak_bin,
    input  wire [ `MW_ACQ_CELL_W-1:0] second_value,

    output wire                       prop_start,
    output wire [`MW_ACQ_PHASE_W-1:0] prop_k,
    output wire [`MW_ACQ_COUNT_W-1:0] prop_m,
    output wire [               31:0] prop_dopp,
    output wire [     `MW_TICK_W-1:0] prop_start_tick,
    input  wire                       prop_done,
    input  wire [                9:0] prop_chip,
    input  wire [               31:0] prop_frac,
    input  wire [`MW_ACQ_PHASE_W-1:0] prop_half,
    input  wire [               31:0] prop_carr_word,
    input  wire [               31:0] prop_code_word,
    input  wire [     `MW_TICK_W-1:0] prop_tx_tick,

    output wire                  m_ho_valid,
    output wire [           3:0] m_ho_ch,
    output wire [          31:0] m_ho_carr,
    output wire [          31:0] m_ho_code,
    output wire [           9:0] m_ho_chip,
    output wire [          31:0] m_ho_frac,
    output wire [`MW_TICK_W-1:0] m_ho_tx_tick,
    output wire [`MW_TICK_W-1:0] m_ho_tick,
    output wire [   `MW_NCH-1:0] ho_drop_evt,

    output wire                         done_evt,
    output wire                         stat_busy,
    output wire                         stat_done,
    output wire                         stat_detected,
    output wire                         stat_aborted,
    output wire                         stat_handover,
    output wire                         stat_refused,
    output wire                         stat_ho_drop,
    output wire [`MW_ACQ_ATTEMPT_W-1:0] stat_attempts,
    output wire [  `MW_ACQ_STATE_W-1:0] stat_state,
    output wire [   `MW_ACQ_CELL_W-1:0] res_peak,
    output wire [   `MW_ACQ_CELL_W-1:0] res_second,
    output wire [  `MW_ACQ_PHASE_W-1:0] res_peak_phase,
    output wire [    `MW_ACQ_BIN_W-1:0] res_peak_bin,
    output wire [  `MW_ACQ_NOISE_W-1:0] res_noise,
    output wire [   `MW_ACQ_CELL_W-1:0] res_dwell_peak,
    output wire [  `MW_ACQ_PHASE_W-1:0] res_dwell_phase,
    output wire [   `MW_ACQ_DBIN_W-1:0] res_dwell_bin,
    output wire [       `MW_TICK_W-1:0] res_capt_tick,
    output wire [                 31:0] res_clocks
);

  localparam ATT_W = `MW_ACQ_ATTEMPT_W;
  localparam THR_W = `MW_ACQ_THRESH_W;
  localparam TICK_W = `MW_TICK_W;
  localparam STEP_W = 3;
  localparam [31:0] HALF_SPAN = ((BINS - 1) / 2) * `MW_ACQ_BIN_STEP;
  localparam [3:0] LAST_CH = 4'd11;

  localparam ST_W = 4;
  localparam [ST_W-1:0] ST_IDLE = 4'd0;
  localparam [ST_W-1:0] ST_CAPTURE = 4'd1;
  localparam [ST_W-1:0] ST_PASSES = 4'd2;
  localparam [ST_W-1:0] ST_COLLECT = 4'd3;
  localparam [ST_W-1:0] ST_PEAK_TEST = 4'd4;
  localparam [ST_W-1:0] ST_DWELL_CAPTURE = 4'd5;
  localparam [ST_W-1:0] ST_DWELL_PROP = 4'd6;
  localparam [ST_W-1:0] ST_DWELL_PASSES = 4'd7;
  localparam [ST_W-1:0] ST_DWELL_COLLECT = 4'd8;
  localparam [ST_W-1:0] ST_DWELL_TEST = 4'd9;
  localparam [ST_W-1:0] ST_HO_SAMPLE = 4'd10;
  localparam [ST_W-1:0] ST_HO_PROP = 4'd11;

  // decision steps
  localparam [STEP_W-1:0] STEP_PRODUCT_LOW = 3'd0;
  localparam [STEP_W-1:0] STEP_DECIDE = 3'd5;

  // handover steps
  localparam [STEP_W-1:0] STEP_HO_LOW = 3'd0;
  localparam [STEP_W-1:0] STEP_HO_START = 3'd2;
  localparam [STEP_W-1:0] STEP_HO_WAIT = 3'd3;

  reg [ST_W-1:0] state_reg;
  reg [STEP_W-1:0] step_reg;

  wire idle = state_reg == ST_IDLE;
  wire abort_go = acq_abort && !idle;
  wire start_ok = acq_start && !acq_abort && idle && cfg_ch <= LAST_CH;
  wire start_refused = acq_start && !acq_abort && !start_ok;

  assign abort = abort_go;

  // configuration copy
  reg [3:0] ch_reg;
  reg [`MW_ACQ_SCALE_W-1:0] scale_reg;
  reg [ATT_W-1:0] attempts_max_reg;
  reg handover_reg;
  reg [31:0] if_reg;
  reg [31:0] dopp_base_reg;
  reg [THR_W-1:0] ratio_reg;
  reg [THR_W-1:0] dwell_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ch_reg           <= 4'd0;
      scale_reg        <= {`MW_ACQ_SCALE_W{1'b0}};
      attempts_max_reg <= {{(ATT_W - 1) {1'b0}}, 1'b1};
      handover_reg     <= 1'b0;
      if_reg           <= 32'd0;
      dopp_base_reg    <= 32'd0;
      ratio_reg        <= {THR_W{1'b0}};
      dwell_reg        <= {THR_W{1'b0}};
    end else if (start_ok) begin
      ch_reg <= cfg_ch;
      scale_reg <= cfg_scale;
      attempts_max_reg <= (cfg_attempts == {ATT_W{1'b0}}) ? {{(ATT_W - 1) {1'b0}}, 1'b1} : cfg_attempts;
      handover_reg <= cfg_handover;
      if_reg <= cfg_if;
      dopp_base_reg <= cfg_dopp - HALF_SPAN;
      ratio_reg <= cfg_ratio;
      dwell_reg <= cfg_dwell;
    end
  end

  assign run_if    = if_reg;
  assign run_scale = scale_reg;
  assign code_ch   = ch_reg;

  // capture and propagation start
  reg cap_req_reg;
  reg cap_wait_reg;
  reg cap_seen_reg;
  reg code_load_reg;
  reg capt_valid_reg;
  reg slip_reg;
  reg prop_start_reg;

  // status
  reg done_evt_reg;
  reg done_reg;
  reg detected_reg;
  reg aborted_reg;
  reg handover_done_reg;
  reg refused_reg;
  reg ho_drop_done_reg;
  reg [ATT_W-1:0] attempts_reg;
  reg [31:0] clocks_reg;

  // submodule results
  wire pass_take;
  wire last_group;
  wire peak_seen;
  wire decide_pass;
  wire [31:0] dopp_peak;
  wire [31:0] dopp_low;
  wire [`MW_ACQ_BIN_W-1:0] dwell_tag;
  wire touched;

  wire dwell_entry = m_max_valid && !m_max_main;
  wire more_attempts = attempts_reg < attempts_max_reg;
  wire decision = (state_reg == ST_PEAK_TEST || state_reg == ST_DWELL_TEST) && step_reg == STEP_DECIDE;
  wire main_collected = state_reg == ST_COLLECT && peak_seen && !noncoh_busy && !search_busy;
  wire dwell_collected = state_reg == ST_DWELL_COLLECT && dwell_entry && m_max_end;

  // a sample off cadence fails the attempt at its next decision, the handover
  // sample included, because the propagation counts samples at five clocks each
  wire slipped = slip_reg || off_cadence;
  wire decide_ok = decision && decide_pass && !slipped;
  wire ho_take = state_reg == ST_HO_SAMPLE && smp_valid;
  wire attempt_fail = decision && !decide_ok || ho_take && slipped;
  wire new_attempt = attempt_fail && more_attempts;
  wire end_plain = attempt_fail && !more_attempts;
  wire end_detect = decide_ok && state_reg == ST_DWELL_TEST && !handover_reg;
  wire end_handover = state_reg == ST_HO_PROP && step_reg == STEP_HO_WAIT && prop_done;
  wire search_end = !abort_go && (end_plain || end_detect || end_handover);
  wire peak_test = state_reg == ST_PEAK_TEST;
  wire dwell_test = state_reg == ST_DWELL_TEST;

  // sequence
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      step_reg  <= {STEP_W{1'b0}};
    end else if (abort_go || search_end) begin
      state_reg <= ST_IDLE;
      step_reg  <= {STEP_W{1'b0}};
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (start_ok) begin
            state_reg <= ST_CAPTURE;
          end
        end
        ST_CAPTURE: begin
          if (cap_seen_reg && code_ready) begin
            state_reg <= ST_PASSES;
          end
        end
        ST_PASSES: begin
          if (pass_take && m_pass_last && last_group) begin
            state_reg <= ST_COLLECT;
          end
        end
        ST_COLLECT: begin
          if (main_collected) begin
            state_reg <= ST_PEAK_TEST;
            step_reg  <= STEP_PRODUCT_LOW;
          end
        end
        ST_PEAK_TEST, ST_DWELL_TEST: begin
          if (decision) begin
            step_reg <= {STEP_W{1'b0}};
            if (!decide_ok) begin
              state_reg <= ST_CAPTURE;
            end else if (state_reg == ST_PEAK_TEST) begin
              state_reg <= ST_DWELL_CAPTURE;
            end else begin
              state_reg <= ST_HO_SAMPLE;
            end
          end else begin
            step_reg <= step_reg + 3'd1;
          end
        end
        ST_DWELL_CAPTURE: begin
          if (cap_seen_reg) begin
            state_reg <= ST_DWELL_PROP;
          end
        end
        ST_DWELL_PROP: begin
          if (!prop_start_reg && prop_done) begin
            state_reg <= ST_DWELL_PASSES;
          end
        end
        ST_DWELL_PASSES: begin
          if (pass_take && m_pass_last) begin
            state_reg <= ST_DWELL_COLLECT;
          end
        end
        ST_DWELL_COLLECT: begin
          if (dwell_collected) begin
            state_reg <= ST_DWELL_TEST;
            step_reg  <= STEP_PRODUCT_LOW;
          end
        end
        ST_HO_SAMPLE: begin
          if (ho_take && slipped) begin
            state_reg <= ST_CAPTURE;
          end else if (ho_take) begin
            state_reg <= ST_HO_PROP;
            step_reg  <= STEP_HO_LOW;
          end
        end
        ST_HO_PROP: begin
          if (step_reg != STEP_HO_WAIT) begin
            step_reg <= step_reg + 3'd1;
          end
        end
        default: begin
          state_reg <= ST_IDLE;
        end
      endcase
    end
  end

  // capture requests, first sample and code load
  wire cap_request = start_ok || new_attempt && !abort_go ||
                     state_reg == ST_PEAK_TEST && decide_ok && !abort_go;
  wire main_first = state_reg == ST_CAPTURE && cap_wait_reg && smp_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      cap_req_reg <= 1'b0;
      cap_wait_reg <= 1'b0;
      cap_seen_reg <= 1'b0;
      code_load_reg <= 1'b0;
      capt_valid_reg <= 1'b0;
    end else begin
      cap_req_reg   <= cap_request;
      code_load_reg <= start_ok;
      if (abort_go || cap_request) begin
        cap_wait_reg <= 1'b0;
        cap_seen_reg <= 1'b0;
      end else if (cap_req_reg) begin
        cap_wait_reg <= 1'b1;
      end else begin
        if (cap_wait_reg && smp_valid) begin
          cap_wait_reg   <= 1'b0;
          capt_valid_reg <= 1'b1;
        end
        if (cap_done) begin
          cap_seen_reg <= 1'b1;
        end
      end
      if (start_ok) begin
        capt_valid_reg <= 1'b0;
      end
    end
  end

  assign cap_req   = cap_req_reg;
  assign code_load = code_load_reg;

  // slip since the first sample of the main capture, which is exempt
  always @(posedge clk) begin
    if (!rst_n) begin
      slip_reg <= 1'b0;
    end else if (main_first) begin
      slip_reg <= 1'b0;
    end else if (off_cadence) begin
      slip_reg <= 1'b1;
    end
  end

  // pass issue
  wire enter_passes = state_reg == ST_CAPTURE && cap_seen_reg && code_ready && !abort_go;
  wire enter_dwell_passes = state_reg == ST_DWELL_PROP && !prop_start_reg && prop_done && !abort_go;

  mw_acq_pass #(
      .GROUPS(GROUPS),
      .BINS  (BINS)
  ) u_pass (
      .clk               (clk),
      .rst_n             (rst_n),
      .abort_go          (abort_go),
      .enter_passes      (enter_passes),
      .enter_dwell_passes(enter_dwell_passes),
      .dopp_base         (dopp_base_reg),
      .dopp_low          (dopp_low),
      .prop_half         (prop_half),
      .pass_take         (pass_take),
      .last_group        (last_group),
      .m_pass_valid      (m_pass_valid),
      .m_pass_ready      (m_pass_ready),
      .m_pass_k0         (m_pass_k0),
      .m_pass_word       (m_pass_word),
      .m_pass_tag        (m_pass_tag),
      .m_pass_first      (m_pass_first),
      .m_pass_last       (m_pass_last),
      .m_pass_main       (m_pass_main),
      .noise_clear       (noise_clear),
      .peak_clear        (peak_clear)
  );

  // results and decisions
  wire attempt_clear = start_ok || new_attempt && !abort_go;

  mw_acq_decide #(
      .GROUPS(GROUPS),
      .BINS  (BINS)
  ) u_decide (
      .clk            (clk),
      .rst_n          (rst_n),
      .attempt_clear  (attempt_clear),
      .enter_passes   (enter_passes),
      .peak_window    (state_reg == ST_PASSES || state_reg == ST_COLLECT),
      .main_collected (main_collected),
      .dwell_collect  (dwell_entry && state_reg == ST_DWELL_COLLECT),
      .peak_test      (peak_test),
      .dwell_test     (dwell_test),
      .step           (step_reg),
      .ratio          (ratio_reg),
      .dwell          (dwell_reg),
      .dopp_base      (dopp_base_reg),
      .peak_done      (peak_done),
      .peak_value     (peak_value),
      .peak_phase     (peak_phase),
      .peak_bin       (peak_bin),
      .second_value   (second_value),
      .noise_sum      (noise_sum),
      .m_max_tap      (m_max_tap),
      .m_max_phase    (m_max_phase),
      .m_max_value    (m_max_value),
      .m_max_tag      (m_max_tag),
      .peak_seen      (peak_seen),
      .decide_pass    (decide_pass),
      .dopp_peak      (dopp_peak),
      .dopp_low       (dopp_low),
      .dwell_tag      (dwell_tag),
      .res_peak       (res_peak),
      .res_second     (res_second),
      .res_peak_phase (res_peak_phase),
      .res_peak_bin   (res_peak_bin),
      .res_noise      (res_noise),
      .res_dwell_peak (res_dwell_peak),
      .res_dwell_phase(res_dwell_phase),
      .res_dwell_bin  (res_dwell_bin)
  );

  // propagation start
  wire dwell_prop_go = state_reg == ST_DWELL_CAPTURE && cap_seen_reg && !abort_go;

  always @(posedge clk) begin
    if (!rst_n) begin
      prop_start_reg <= 1'b0;
    end else begin
      prop_start_reg <= 1'b0;
      if (dwell_prop_go) begin
        prop_start_reg <= 1'b1;
      end
      if (state_reg == ST_HO_PROP && step_reg == STEP_HO_START) begin
        prop_start_reg <= !abort_go;
      end
    end
  end

  assign prop_start = prop_start_reg;

  // propagation operands and handover
  wire ho_record = end_handover && !abort_go;

  mw_acq_handover u_handover (
      .clk             (clk),
      .rst_n           (rst_n),
      .smp_valid       (smp_valid),
      .tick            (tick),
      .tstep_stb       (tstep_stb),
      .tstep_ticks     (tstep_ticks),
      .ch_enable       (ch_enable),
      .host_start_valid(host_start_valid),
      .host_start_ch   (host_start_ch),
      .host_code_wr    (host_code_wr),
      .host_code_ch    (host_code_ch),
      .start_ok        (start_ok),
      .idle            (idle),
      .ch              (ch_reg),
      .dwell_prop_go   (dwell_prop_go),
      .ho_sample       (state_reg == ST_HO_SAMPLE),
      .ho_prop         (state_reg == ST_HO_PROP),
      .step            (step_reg),
      .ho_record       (ho_record),
      .cap_start_count (cap_start_count),
      .smp_count       (smp_count),
      .peak_phase      (res_peak_phase),
      .dwell_phase     (res_dwell_phase),
      .dwell_tag       (dwell_tag),
      .dopp_peak       (dopp_peak),
      .dopp_low        (dopp_low),
      .prop_k          (prop_k),
      .prop_m          (prop_m),
      .prop_dopp       (prop_dopp),
      .prop_start_tick (prop_start_tick),
      .prop_chip       (prop_chip),
      .prop_frac       (prop_frac),
      .prop_carr_word  (prop_carr_word),
      .prop_code_word  (prop_code_word),
      .prop_tx_tick    (prop_tx_tick),
      .touched         (touched),
      .m_ho_valid      (m_ho_valid),
      .m_ho_ch         (m_ho_ch),
      .m_ho_carr       (m_ho_carr),
      .m_ho_code       (m_ho_code),
      .m_ho_chip       (m_ho_chip),
      .m_ho_frac       (m_ho_frac),
      .m_ho_tx_tick    (m_ho_tx_tick),
      .m_ho_tick       (m_ho_tick),
      .ho_drop_evt     (ho_drop_evt)
  );


  // status
  always @(posedge clk) begin
    if (!rst_n) begin
      done_evt_reg      <= 1'b0;
      done_reg          <= 1'b0;
      detected_reg      <= 1'b0;
      aborted_reg       <= 1'b0;
      handover_done_reg <= 1'b0;
      refused_reg       <= 1'b0;
      ho_drop_done_reg  <= 1'b0;
      attempts_reg      <= {ATT_W{1'b0}};
      clocks_reg        <= 32'd0;
    end else begin
      done_evt_reg <= abort_go || search_end;
      if (start_ok) begin
        done_reg          <= 1'b0;
        detected_reg      <= 1'b0;
        aborted_reg       <= 1'b0;
        handover_done_reg <= 1'b0;
        refused_reg       <= 1'b0;
        ho_drop_done_reg  <= 1'b0;
        attempts_reg      <= {{(ATT_W - 1) {1'b0}}, 1'b1};
        clocks_reg        <= 32'd1;
      end else begin
        if (start_refused) begin
          refused_reg <= 1'b1;
        end
        if (abort_go || search_end) begin
          done_reg <= 1'b1;
        end
        if (abort_go) begin
          aborted_reg <= 1'b1;
        end
        if (decide_ok && dwell_test && !abort_go) begin
          detected_reg <= 1'b1;
        end
        if (ho_take && slipped && !abort_go) begin
          detected_reg <= 1'b0;
        end
        if (ho_record) begin
          if (touched) begin
            ho_drop_done_reg <= 1'b1;
          end else begin
            handover_done_reg <= 1'b1;
          end
        end
        if (new_attempt && !abort_go) begin
          attempts_reg <= attempts_reg + 1'b1;
        end
        if (!idle) begin
          clocks_reg <= clocks_reg + 32'd1;
        end
      end
    end
  end

  assign done_evt = done_evt_reg;
  assign stat_busy = !idle || done_evt_reg;
  assign stat_done = done_reg;
  assign stat_detected = detected_reg;
  assign stat_aborted = aborted_reg;
  assign stat_handover = handover_done_reg;
  assign stat_refused = refused_reg;
  assign stat_ho_drop = ho_drop_done_reg;
  assign stat_attempts = attempts_reg;
  assign stat_state    = (state_reg == ST_IDLE) ? `MW_ACQ_IDLE :
                         (state_reg == ST_CAPTURE) ? `MW_ACQ_CAPTURE :
                         (state_reg == ST_PASSES || state_reg == ST_COLLECT || state_reg == ST_PEAK_TEST) ?
                         `MW_ACQ_SEARCH : `MW_ACQ_DWELL;

  assign res_capt_tick = capt_valid_reg ? cap_tick : {TICK_W{1'b0}};
  assign res_clocks = clocks_reg;

endmodule
