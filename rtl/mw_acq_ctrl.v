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

  localparam PHASE_W = `MW_ACQ_PHASE_W;
  localparam BIN_W = `MW_ACQ_BIN_W;
  localparam DBIN_W = `MW_ACQ_DBIN_W;
  localparam CELL_W = `MW_ACQ_CELL_W;
  localparam NOISE_W = `MW_ACQ_NOISE_W;
  localparam ATT_W = `MW_ACQ_ATTEMPT_W;
  localparam THR_W = `MW_ACQ_THRESH_W;
  localparam TICK_W = `MW_TICK_W;
  localparam TSTEP_W = `MW_STEP_W;
  localparam GROUP_W = 4;
  localparam STEP_W = 3;
  localparam CMP_W = 64;
  localparam integer K = (GROUPS == 16) ? `MW_ACQ_PHASES : `MW_ACQ_TAPS * GROUPS;
  localparam integer N = K * BINS;
  localparam N_W = 16;
  localparam [N_W-1:0] CELLS = N[N_W-1:0];
  localparam [31:0] BIN_STEP = `MW_ACQ_BIN_STEP;
  localparam [31:0] TWO_STEPS = 2 * `MW_ACQ_BIN_STEP;
  localparam [31:0] HALF_SPAN = ((BINS - 1) / 2) * `MW_ACQ_BIN_STEP;
  localparam integer LAST_BIN_I = BINS - 1;
  localparam [BIN_W-1:0] LAST_BIN = LAST_BIN_I[BIN_W-1:0];
  localparam integer LAST_GROUP_I = GROUPS - 1;
  localparam [GROUP_W-1:0] LAST_GROUP = LAST_GROUP_I[GROUP_W-1:0];
  localparam [PHASE_W-1:0] GROUP_STRIDE = `MW_ACQ_TAPS;
  localparam [PHASE_W-1:0] CENTRE_TAP = `MW_ACQ_TAPS / 2;
  localparam [PHASE_W-1:0] CENTRE_WRAP = `MW_ACQ_PHASES - `MW_ACQ_TAPS / 2;
  localparam [PHASE_W:0] PHASES = `MW_ACQ_PHASES;
  localparam [`MW_ACQ_TAP_W-1:0] TAP_LOW = 7'd63;
  localparam [`MW_ACQ_TAP_W-1:0] TAP_MID = 7'd64;
  localparam [`MW_ACQ_TAP_W-1:0] TAP_HIGH = 7'd65;
  localparam [31:0] HO_LEAD = `MW_ACQ_HO_LEAD;
  localparam [31:0] HO_START = 5 * `MW_ACQ_HO_LEAD;
  localparam [3:0] LAST_CH = 4'd11;
  localparam NCH = `MW_NCH;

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
  localparam [STEP_W-1:0] STEP_PRODUCT_HIGH = 3'd1;
  localparam [STEP_W-1:0] STEP_SUM_LOW = 3'd2;
  localparam [STEP_W-1:0] STEP_SUM_HIGH = 3'd3;
  localparam [STEP_W-1:0] STEP_COMPARE = 3'd4;
  localparam [STEP_W-1:0] STEP_DECIDE = 3'd5;

  // handover steps
  localparam [STEP_W-1:0] STEP_HO_LOW = 3'd0;
  localparam [STEP_W-1:0] STEP_HO_HIGH = 3'd1;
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

  // main results
  reg [CELL_W-1:0] peak_reg;
  reg [CELL_W-1:0] second_reg;
  reg [PHASE_W-1:0] peak_phase_reg;
  reg [BIN_W-1:0] peak_bin_reg;
  reg [NOISE_W-1:0] noise_reg;
  reg peak_seen_reg;

  // dwell results
  reg [CELL_W-1:0] dwell_value_reg;
  reg [PHASE_W:0] dwell_raw_reg;
  reg [BIN_W-1:0] dwell_tag_reg;
  reg [CELL_W-1:0] dwell_peak_reg;
  reg [PHASE_W-1:0] dwell_phase_reg;
  reg [DBIN_W-1:0] dwell_bin_reg;
  reg [31:0] dwell_dopp_reg;

  // decision datapath
  reg [CMP_W-1:0] lhs_reg;
  reg [CMP_W-1:0] rhs_reg;
  reg [40:0] part_low_reg;
  reg [40:0] product_reg;
  reg [17:0] mid_reg;
  reg high_gt_reg;
  reg high_eq_reg;
  reg low_gt_reg;
  reg low_eq_reg;
  reg [31:0] bin_offset_reg;
  reg [31:0] dopp_peak_reg;
  reg [31:0] dopp_low_reg;

  // pass issue
  reg pass_valid_reg;
  reg [PHASE_W-1:0] pass_k0_reg;
  reg [31:0] pass_dopp_reg;
  reg [BIN_W-1:0] pass_tag_reg;
  reg pass_first_reg;
  reg pass_last_reg;
  reg pass_main_reg;
  reg [GROUP_W-1:0] pass_group_reg;

  // capture and handover
  reg cap_req_reg;
  reg cap_wait_reg;
  reg cap_seen_reg;
  reg code_load_reg;
  reg capt_valid_reg;
  reg noise_clear_reg;
  reg peak_clear_reg;
  reg [TICK_W-1:0] ho_tick_reg;
  reg [TICK_W-1:0] ho_shift_reg;
  reg [31:0] ho_count_reg;
  reg ho_carry_reg;
  reg prop_start_reg;
  reg [PHASE_W-1:0] prop_k_reg;
  reg [31:0] prop_m_reg;
  reg [31:0] prop_dopp_reg;
  reg [TICK_W-1:0] prop_tick_reg;

  reg ho_valid_reg;
  reg [3:0] ho_ch_reg;
  reg [31:0] ho_carr_reg;
  reg [31:0] ho_code_reg;
  reg [9:0] ho_chip_reg;
  reg [31:0] ho_frac_reg;
  reg [TICK_W-1:0] ho_tx_reg;
  reg [TICK_W-1:0] ho_start_reg;
  reg touched_reg;
  reg [NCH-1:0] ho_drop_reg;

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

  wire pass_take = pass_valid_reg && m_pass_ready;
  wire dwell_entry = m_max_valid && !m_max_main;
  wire more_attempts = attempts_reg < attempts_max_reg;
  wire decide_pass = (state_reg == ST_PEAK_TEST) ? (high_gt_reg || high_eq_reg && (low_gt_reg || low_eq_reg))
                                                  : (high_gt_reg || high_eq_reg && low_gt_reg);
  wire decision = (state_reg == ST_PEAK_TEST || state_reg == ST_DWELL_TEST) && step_reg == STEP_DECIDE;
  wire main_collected = state_reg == ST_COLLECT && peak_seen_reg && !noncoh_busy && !search_busy;
  wire dwell_collected = state_reg == ST_DWELL_COLLECT && dwell_entry && m_max_end;
  wire new_attempt = decision && !decide_pass && more_attempts;
  wire end_plain = decision && !decide_pass && !more_attempts;
  wire end_detect = decision && decide_pass && state_reg == ST_DWELL_TEST && !handover_reg;
  wire end_handover = state_reg == ST_HO_PROP && step_reg == STEP_HO_WAIT && prop_done;
  wire search_end = !abort_go && (end_plain || end_detect || end_handover);

  // dwell phase reduced modulo the phase count
  wire [PHASE_W-1:0] dwell_wrapped = dwell_raw_reg[PHASE_W-1:0] - PHASES[PHASE_W-1:0];
  wire [PHASE_W-1:0] dwell_phase = (dwell_raw_reg >= PHASES) ? dwell_wrapped : dwell_raw_reg[PHASE_W-1:0];
  wire [DBIN_W-1:0] dwell_bin = {1'b0, peak_bin_reg} + {1'b0, dwell_tag_reg} - {{(DBIN_W - 1) {1'b0}}, 1'b1};

  // dwell start phase, centred on the propagated half-chip
  wire [PHASE_W-1:0] dwell_k0 = (prop_half >= CENTRE_TAP) ? prop_half - CENTRE_TAP : prop_half + CENTRE_WRAP;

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
          if (pass_take && pass_last_reg && pass_group_reg == LAST_GROUP) begin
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
            if (!decide_pass) begin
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
          if (pass_take && pass_last_reg) begin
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
          if (smp_valid) begin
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
                     state_reg == ST_PEAK_TEST && decision && decide_pass && !abort_go;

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

  // pass issue
  wire enter_passes = state_reg == ST_CAPTURE && cap_seen_reg && code_ready && !abort_go;
  wire enter_dwell_passes = state_reg == ST_DWELL_PROP && !prop_start_reg && prop_done && !abort_go;

  always @(posedge clk) begin
    if (!rst_n) begin
      pass_valid_reg  <= 1'b0;
      pass_k0_reg     <= {PHASE_W{1'b0}};
      pass_dopp_reg   <= 32'd0;
      pass_tag_reg    <= {BIN_W{1'b0}};
      pass_first_reg  <= 1'b0;
      pass_last_reg   <= 1'b0;
      pass_main_reg   <= 1'b0;
      pass_group_reg  <= {GROUP_W{1'b0}};
      noise_clear_reg <= 1'b0;
      peak_clear_reg  <= 1'b0;
    end else begin
      noise_clear_reg <= enter_passes;
      peak_clear_reg  <= enter_passes;
      if (abort_go) begin
        pass_valid_reg <= 1'b0;
      end else if (enter_passes) begin
        pass_valid_reg <= 1'b1;
        pass_k0_reg    <= {PHASE_W{1'b0}};
        pass_dopp_reg  <= dopp_base_reg;
        pass_tag_reg   <= {BIN_W{1'b0}};
        pass_first_reg <= 1'b1;
        pass_last_reg  <= BINS == 1;
        pass_main_reg  <= 1'b1;
        pass_group_reg <= {GROUP_W{1'b0}};
      end else if (enter_dwell_passes) begin
        pass_valid_reg <= 1'b1;
        pass_k0_reg    <= dwell_k0;
        pass_dopp_reg  <= dopp_low_reg;
        pass_tag_reg   <= {BIN_W{1'b0}};
        pass_first_reg <= 1'b1;
        pass_last_reg  <= 1'b0;
        pass_main_reg  <= 1'b0;
        pass_group_reg <= {GROUP_W{1'b0}};
      end else if (pass_take) begin
        pass_first_reg <= 1'b0;
        if (!pass_main_reg) begin
          pass_valid_reg <= !pass_last_reg;
          pass_tag_reg   <= pass_tag_reg + 1'b1;
          pass_dopp_reg  <= pass_dopp_reg + BIN_STEP;
          pass_last_reg  <= pass_tag_reg == {{(BIN_W - 1) {1'b0}}, 1'b1};
        end else if (!pass_last_reg) begin
          pass_tag_reg  <= pass_tag_reg + 1'b1;
          pass_dopp_reg <= pass_dopp_reg + BIN_STEP;
          pass_last_reg <= pass_tag_reg + 1'b1 == LAST_BIN;
        end else if (pass_group_reg != LAST_GROUP) begin
          pass_k0_reg    <= pass_k0_reg + GROUP_STRIDE;
          pass_group_reg <= pass_group_reg + 1'b1;
          pass_tag_reg   <= {BIN_W{1'b0}};
          pass_dopp_reg  <= dopp_base_reg;
          pass_first_reg <= 1'b1;
          pass_last_reg  <= BINS == 1;
        end else begin
          pass_valid_reg <= 1'b0;
        end
      end
    end
  end

  assign m_pass_valid = pass_valid_reg && !abort_go;
  assign m_pass_k0    = pass_k0_reg;
  assign m_pass_word  = {pass_dopp_reg[28:0], 3'b000};
  assign m_pass_tag   = pass_tag_reg;
  assign m_pass_first = pass_first_reg;
  assign m_pass_last  = pass_last_reg;
  assign m_pass_main  = pass_main_reg;
  assign noise_clear  = noise_clear_reg;
  assign peak_clear   = peak_clear_reg;

  // results of each attempt
  wire attempt_clear = start_ok || new_attempt && !abort_go;
  wire dwell_low_in = dwell_entry && state_reg == ST_DWELL_COLLECT && m_max_tap == TAP_LOW;
  wire dwell_higher_in = dwell_entry && state_reg == ST_DWELL_COLLECT &&
                         (m_max_tap == TAP_MID || m_max_tap == TAP_HIGH) && m_max_value > dwell_value_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      peak_reg        <= {CELL_W{1'b0}};
      second_reg      <= {CELL_W{1'b0}};
      peak_phase_reg  <= {PHASE_W{1'b0}};
      peak_bin_reg    <= {BIN_W{1'b0}};
      noise_reg       <= {NOISE_W{1'b0}};
      peak_seen_reg   <= 1'b0;
      dwell_value_reg <= {CELL_W{1'b0}};
      dwell_raw_reg   <= {(PHASE_W + 1) {1'b0}};
      dwell_tag_reg   <= {BIN_W{1'b0}};
      dwell_peak_reg  <= {CELL_W{1'b0}};
      dwell_phase_reg <= {PHASE_W{1'b0}};
      dwell_bin_reg   <= {DBIN_W{1'b0}};
    end else if (attempt_clear) begin
      peak_reg        <= {CELL_W{1'b0}};
      second_reg      <= {CELL_W{1'b0}};
      peak_phase_reg  <= {PHASE_W{1'b0}};
      peak_bin_reg    <= {BIN_W{1'b0}};
      noise_reg       <= {NOISE_W{1'b0}};
      peak_seen_reg   <= 1'b0;
      dwell_value_reg <= {CELL_W{1'b0}};
      dwell_peak_reg  <= {CELL_W{1'b0}};
      dwell_phase_reg <= {PHASE_W{1'b0}};
      dwell_bin_reg   <= {DBIN_W{1'b0}};
    end else begin
      if (enter_passes) begin
        peak_seen_reg <= 1'b0;
      end else if (peak_done && (state_reg == ST_PASSES || state_reg == ST_COLLECT)) begin
        peak_seen_reg  <= 1'b1;
        peak_reg       <= peak_value;
        second_reg     <= second_value;
        peak_phase_reg <= peak_phase;
        peak_bin_reg   <= peak_bin;
      end
      if (main_collected) begin
        noise_reg <= noise_sum;
      end
      if (dwell_low_in || dwell_higher_in) begin
        dwell_value_reg <= m_max_value;
        dwell_raw_reg   <= m_max_phase;
        dwell_tag_reg   <= m_max_tag;
      end
      if (state_reg == ST_DWELL_TEST && step_reg == STEP_PRODUCT_LOW) begin
        dwell_peak_reg  <= dwell_value_reg;
        dwell_phase_reg <= dwell_phase;
        dwell_bin_reg   <= dwell_bin;
      end
    end
  end

  // peak test P 256 >= ratio Q, dwell test V N 256 > dwell noise
  wire dwell_test = state_reg == ST_DWELL_TEST;
  wire testing = state_reg == ST_PEAK_TEST || dwell_test;

  // one multiplier for ratio Q, the halves of dwell noise and V N
  reg [THR_W-1:0] factor;
  reg [CELL_W-1:0] operand;
  wire [40:0] product = factor * operand;

  always @(*) begin
    factor  = ratio_reg;
    operand = {CELL_W{1'b0}};
    if (!dwell_test) begin
      if (step_reg == STEP_PRODUCT_LOW) begin
        operand = second_reg;
      end
    end else if (step_reg == STEP_PRODUCT_LOW) begin
      factor  = dwell_reg;
      operand = {1'b0, noise_reg[23:0]};
    end else if (step_reg == STEP_PRODUCT_HIGH) begin
      factor  = dwell_reg;
      operand = {1'b0, noise_reg[47:24]};
    end else begin
      factor  = CELLS;
      operand = dwell_value_reg;
    end
  end

  wire [31:0] bin_offset = {{(32 - BIN_W) {1'b0}}, peak_bin_reg} * BIN_STEP;

  always @(posedge clk) begin
    if (!rst_n) begin
      lhs_reg        <= {CMP_W{1'b0}};
      rhs_reg        <= {CMP_W{1'b0}};
      part_low_reg   <= 41'd0;
      product_reg    <= 41'd0;
      mid_reg        <= 18'd0;
      high_gt_reg    <= 1'b0;
      high_eq_reg    <= 1'b0;
      low_gt_reg     <= 1'b0;
      low_eq_reg     <= 1'b0;
      bin_offset_reg <= 32'd0;
      dopp_peak_reg  <= 32'd0;
      dopp_low_reg   <= 32'd0;
    end else if (testing) begin
      case (step_reg)
        STEP_PRODUCT_LOW: begin
          product_reg <= product;
          if (!dwell_test) begin
            lhs_reg        <= {{(CMP_W - CELL_W - 8) {1'b0}}, peak_reg, 8'd0};
            bin_offset_reg <= bin_offset;
          end
        end
        STEP_PRODUCT_HIGH: begin
          part_low_reg  <= product_reg;
          product_reg   <= product;
          dopp_peak_reg <= dwell_test ? dopp_peak_reg : dopp_base_reg + bin_offset_reg;
        end
        STEP_SUM_LOW: begin
          mid_reg      <= {2'b00, product_reg[15:0]} + {1'b0, part_low_reg[40:24]};
          dopp_low_reg <= dwell_test ? dopp_low_reg : dopp_peak_reg - BIN_STEP;
          if (dwell_test) begin
            lhs_reg <= {{(CMP_W - 49) {1'b0}}, product, 8'd0};
          end
        end
        STEP_SUM_HIGH: begin
          rhs_reg <= {
            product_reg[39:16] + {22'd0, mid_reg[17:16]}, mid_reg[15:0], part_low_reg[23:0]
          };
        end
        STEP_COMPARE: begin
          high_gt_reg <= lhs_reg[63:32] > rhs_reg[63:32];
          high_eq_reg <= lhs_reg[63:32] == rhs_reg[63:32];
          low_gt_reg  <= lhs_reg[31:0] > rhs_reg[31:0];
          low_eq_reg  <= lhs_reg[31:0] == rhs_reg[31:0];
        end
        default: begin
        end
      endcase
    end
  end

  // handover sample, operands and record
  wire [32:0] ho_tick_low = {1'b0, ho_tick_reg[31:0]} + {1'b0, HO_START};
  wire [31:0] tag_dopp = (dwell_tag_reg == {BIN_W{1'b0}}) ? 32'd0 :
                         (dwell_tag_reg == {{(BIN_W - 1) {1'b0}}, 1'b1}) ? BIN_STEP : TWO_STEPS;
  wire ho_record = end_handover && !abort_go;

  // time steps from the handover sample up to the record move the start tick
  // but not the transmit-epoch tick
  wire [TICK_W-1:0] step_now = tstep_stb ?
      {{(TICK_W - TSTEP_W) {tstep_ticks[TSTEP_W-1]}}, tstep_ticks} : {TICK_W{1'b0}};
  wire [TICK_W-1:0] ho_shift_next = ho_shift_reg + step_now;

  // target touched by the host since the start
  wire [NCH-1:0] target;
  genvar c;
  generate
    for (c = 0; c < NCH; c = c + 1) begin : g_target
      localparam integer CH_VALUE = c;
      assign target[c] = ch_reg == CH_VALUE[3:0];
    end
  endgenerate

  wire touch_start = host_start_valid && host_start_ch == ch_reg;
  wire touch_enable = |(target & ~ch_enable);
  wire touch_code = host_code_wr && host_code_ch == ch_reg;
  wire touch = touch_start || touch_enable || touch_code;
  wire touched = touched_reg || touch;

  always @(posedge clk) begin
    if (!rst_n) begin
      touched_reg <= 1'b0;
    end else if (start_ok) begin
      touched_reg <= 1'b0;
    end else if (!idle && touch) begin
      touched_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ho_tick_reg    <= {TICK_W{1'b0}};
      ho_shift_reg   <= {TICK_W{1'b0}};
      ho_count_reg   <= 32'd0;
      ho_carry_reg   <= 1'b0;
      dwell_dopp_reg <= 32'd0;
      prop_start_reg <= 1'b0;
      prop_k_reg     <= {PHASE_W{1'b0}};
      prop_m_reg     <= 32'd0;
      prop_dopp_reg  <= 32'd0;
      prop_tick_reg  <= {TICK_W{1'b0}};
    end else begin
      prop_start_reg <= 1'b0;
      if (state_reg == ST_DWELL_CAPTURE && cap_seen_reg && !abort_go) begin
        prop_start_reg <= 1'b1;
        prop_k_reg     <= peak_phase_reg;
        prop_m_reg     <= cap_start_count;
        prop_dopp_reg  <= dopp_peak_reg;
      end
      if (state_reg == ST_HO_SAMPLE && smp_valid) begin
        ho_tick_reg  <= tick;
        ho_shift_reg <= step_now;
        ho_count_reg <= smp_count;
      end else if (state_reg == ST_HO_PROP) begin
        ho_shift_reg <= ho_shift_next;
      end
      if (state_reg == ST_HO_PROP) begin
        case (step_reg)
          STEP_HO_LOW: begin
            prop_tick_reg[31:0] <= ho_tick_low[31:0];
            ho_carry_reg        <= ho_tick_low[32];
            prop_m_reg          <= ho_count_reg + HO_LEAD;
            prop_k_reg          <= dwell_phase_reg;
            dwell_dopp_reg      <= dopp_low_reg + tag_dopp;
          end
          STEP_HO_HIGH: begin
            prop_tick_reg[TICK_W-1:32] <= ho_tick_reg[TICK_W-1:32] + {{(TICK_W - 33) {1'b0}}, ho_carry_reg};
            prop_dopp_reg <= dwell_dopp_reg;
          end
          STEP_HO_START: begin
            prop_start_reg <= !abort_go;
          end
          default: begin
          end
        endcase
      end
    end
  end

  assign prop_start      = prop_start_reg;
  assign prop_k          = prop_k_reg;
  assign prop_m          = prop_m_reg;
  assign prop_dopp       = prop_dopp_reg;
  assign prop_start_tick = prop_tick_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ho_valid_reg <= 1'b0;
      ho_ch_reg    <= 4'd0;
      ho_carr_reg  <= 32'd0;
      ho_code_reg  <= 32'd0;
      ho_chip_reg  <= 10'd0;
      ho_frac_reg  <= 32'd0;
      ho_tx_reg    <= {TICK_W{1'b0}};
      ho_start_reg <= {TICK_W{1'b0}};
      ho_drop_reg  <= {NCH{1'b0}};
    end else begin
      ho_valid_reg <= 1'b0;
      ho_drop_reg  <= {NCH{1'b0}};
      if (ho_record) begin
        if (touched) begin
          ho_drop_reg <= target;
        end else begin
          ho_valid_reg <= 1'b1;
        end
        ho_ch_reg    <= ch_reg;
        ho_carr_reg  <= prop_carr_word;
        ho_code_reg  <= prop_code_word;
        ho_chip_reg  <= prop_chip;
        ho_frac_reg  <= prop_frac;
        ho_tx_reg    <= prop_tx_tick;
        ho_start_reg <= prop_tick_reg + ho_shift_next;
      end
    end
  end

  assign m_ho_valid   = ho_valid_reg;
  assign m_ho_ch      = ho_ch_reg;
  assign m_ho_carr    = ho_carr_reg;
  assign m_ho_code    = ho_code_reg;
  assign m_ho_chip    = ho_chip_reg;
  assign m_ho_frac    = ho_frac_reg;
  assign m_ho_tx_tick = ho_tx_reg;
  assign m_ho_tick    = ho_start_reg;
  assign ho_drop_evt  = ho_drop_reg;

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
        if (decision && decide_pass && dwell_test && !abort_go) begin
          detected_reg <= 1'b1;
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

  assign res_peak = peak_reg;
  assign res_second = second_reg;
  assign res_peak_phase = peak_phase_reg;
  assign res_peak_bin = peak_bin_reg;
  assign res_noise = noise_reg;
  assign res_dwell_peak = dwell_peak_reg;
  assign res_dwell_phase = dwell_phase_reg;
  assign res_dwell_bin = dwell_bin_reg;
  assign res_capt_tick = capt_valid_reg ? cap_tick : {TICK_W{1'b0}};
  assign res_clocks = clocks_reg;

endmodule
