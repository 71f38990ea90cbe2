`include "mw_defs.vh"

module mw_acq_ctrl_chk #(
    parameter GROUPS = `MW_ACQ_GROUPS,
    parameter BINS   = `MW_ACQ_BINS
) (
    input logic clk,
    input logic rst_n,

    input logic                  smp_valid,
    input logic [`MW_TICK_W-1:0] tick,
    input logic                  tstep_stb,
    input logic [`MW_STEP_W-1:0] tstep_ticks,
    input logic                  acq_start,
    input logic                  acq_abort,
    input logic [           3:0] cfg_ch,

    input logic [`MW_NCH-1:0] ch_enable,
    input logic               host_start_valid,
    input logic [        3:0] host_start_ch,
    input logic               host_code_wr,
    input logic [        3:0] host_code_ch,

    input logic                         start_ok,
    input logic                         start_refused,
    input logic                         abort_go,
    input logic                         idle,
    input logic [                  3:0] state_reg,
    input logic [`MW_ACQ_ATTEMPT_W-1:0] attempts_max_reg,
    input logic                         handover_reg,
    input logic                         cap_wait_reg,
    input logic                         cap_req_reg,
    input logic                         slip_reg,

    input logic                       cap_req,
    input logic [     `MW_TICK_W-1:0] cap_tick,
    input logic                       code_load,
    input logic                       m_pass_valid,
    input logic                       m_pass_ready,
    input logic [`MW_ACQ_PHASE_W-1:0] m_pass_k0,
    input logic [               31:0] m_pass_word,
    input logic [  `MW_ACQ_BIN_W-1:0] m_pass_tag,
    input logic                       m_pass_first,
    input logic                       m_pass_last,
    input logic                       m_pass_main,
    input logic                       noise_clear,
    input logic                       peak_clear,
    input logic                       prop_start,
    input logic                       prop_done,

    input logic                         m_ho_valid,
    input logic [                  3:0] m_ho_ch,
    input logic [                  9:0] m_ho_chip,
    input logic [       `MW_TICK_W-1:0] m_ho_tx_tick,
    input logic [       `MW_TICK_W-1:0] m_ho_tick,
    input logic [          `MW_NCH-1:0] ho_drop_evt,
    input logic                         done_evt,
    input logic                         stat_busy,
    input logic                         stat_done,
    input logic                         stat_detected,
    input logic                         stat_aborted,
    input logic                         stat_handover,
    input logic                         stat_refused,
    input logic                         stat_ho_drop,
    input logic [`MW_ACQ_ATTEMPT_W-1:0] stat_attempts,
    input logic [  `MW_ACQ_STATE_W-1:0] stat_state,
    input logic [   `MW_ACQ_CELL_W-1:0] res_peak,
    input logic [  `MW_ACQ_NOISE_W-1:0] res_noise,
    input logic [   `MW_ACQ_CELL_W-1:0] res_dwell_peak,
    input logic [       `MW_TICK_W-1:0] res_capt_tick,
    input logic [                 31:0] res_clocks
);

  localparam int MainPasses = GROUPS * BINS;

  // searches and passes as counted here
  logic open;
  logic aborted_open;
  logic [9:0] main_passes;
  logic [1:0] dwell_passes;
  logic [31:0] clocks;

  wire take = m_pass_valid && m_pass_ready;
  wire in_search = stat_state == `MW_ACQ_SEARCH;
  wire [`MW_ACQ_PHASE_W+32+`MW_ACQ_BIN_W+2:0] pass_fields = {
    m_pass_k0, m_pass_word, m_pass_tag, m_pass_first, m_pass_last, m_pass_main
  };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open         <= 1'b0;
      aborted_open <= 1'b0;
      main_passes  <= '0;
      dwell_passes <= '0;
      clocks       <= '0;
    end else begin
      if (start_ok) begin
        open         <= 1'b1;
        aborted_open <= 1'b0;
        clocks       <= 32'd1;
      end else begin
        if (done_evt) begin
          open <= 1'b0;
        end
        if (abort_go) begin
          aborted_open <= 1'b1;
        end
        if (open && !done_evt) begin
          clocks <= clocks + 32'd1;
        end
      end
      if (noise_clear) begin
        main_passes <= {9'd0, take && m_pass_main};
      end else if (take && m_pass_main) begin
        main_passes <= main_passes + 10'd1;
      end
      if (abort_go || noise_clear) begin
        dwell_passes <= '0;
      end else if (take && !m_pass_main) begin
        dwell_passes <= m_pass_last ? 2'd0 : dwell_passes + 2'd1;
      end
    end
  end

  // target channel and whether the host touched it since the start
  logic [3:0] target;
  logic touched;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      target  <= '0;
      touched <= 1'b0;
    end else if (start_ok) begin
      target  <= cfg_ch;
      touched <= 1'b0;
    end else if (open && !done_evt) begin
      if (host_start_valid && host_start_ch == target) touched <= 1'b1;
      if (!ch_enable[target]) touched <= 1'b1;
      if (host_code_wr && host_code_ch == target) touched <= 1'b1;
    end
  end

  // tick of the clock before
  logic [`MW_TICK_W-1:0] first_tick;
  always_ff @(posedge clk) first_tick <= tick;

  // reset
  a_reset :
  assert property (@(posedge clk) !rst_n |=> idle && !done_evt && !m_ho_valid && ho_drop_evt == '0 && !stat_busy &&
      !stat_refused && !stat_ho_drop);

  // start, refusal, abort
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start_ok |-> idle && !acq_abort);
  a_start_clears :
  assert property (@(posedge clk) disable iff (!rst_n) start_ok |=> stat_busy && !stat_done && !stat_detected &&
      !stat_aborted && !stat_handover && !stat_refused && !stat_ho_drop && stat_attempts == 1 && res_peak == '0 &&
      res_noise == '0 && res_dwell_peak == '0 && res_capt_tick == '0);
  a_start_loads_code :
  assert property (@(posedge clk) disable iff (!rst_n) start_ok |=> code_load && cap_req);
  a_refused_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) start_refused |=> stat_refused);
  a_refused_changes_nothing :
  assert property (@(posedge clk) disable iff (!rst_n) start_refused && idle |=> idle && !done_evt);
  a_abort_ends :
  assert property (@(posedge clk) disable iff (!rst_n) abort_go |=> idle && done_evt && stat_aborted && stat_done);
  a_abort_idle_nothing :
  assert property (@(posedge clk) disable iff (!rst_n) acq_abort && idle |=> idle && !done_evt);

  // done once per accepted start
  a_done_open :
  assert property (@(posedge clk) disable iff (!rst_n) done_evt |-> open);
  a_start_closed :
  assert property (@(posedge clk) disable iff (!rst_n) start_ok |-> !open || done_evt);
  a_done_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) done_evt |=> !done_evt);
  a_done_idle :
  assert property (@(posedge clk) disable iff (!rst_n) done_evt |-> idle && stat_done);

  // busy and done agree
  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n) stat_busy == (open || done_evt));
  a_done_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) stat_done && stat_busy |-> done_evt);
  a_state_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (stat_state == `MW_ACQ_IDLE) == idle);
  a_clocks :
  assert property (@(posedge clk) disable iff (!rst_n) open |-> res_clocks == clocks);

  // attempts
  a_attempts_max :
  assert property (@(posedge clk) disable iff (!rst_n) stat_attempts <= attempts_max_reg);
  a_attempts_begun :
  assert property (@(posedge clk) disable iff (!rst_n) !idle |-> stat_attempts != '0);
  a_attempts_max_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) attempts_max_reg != '0);

  // handover
  a_ho_done :
  assert property (@(posedge clk) disable iff (!rst_n) m_ho_valid |-> done_evt && !stat_aborted && stat_detected);
  a_ho_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) m_ho_valid |-> handover_reg && m_ho_ch <= 4'd11);
  a_ho_not_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n) aborted_open |-> !m_ho_valid && ho_drop_evt == '0);
  a_ho_untouched :
  assert property (@(posedge clk) disable iff (!rst_n) m_ho_valid |-> !touched && m_ho_ch == target);
  a_ho_drop_touched :
  assert property (@(posedge clk) disable iff (!rst_n) ho_drop_evt != '0 |-> touched && !m_ho_valid && done_evt &&
      stat_detected && stat_ho_drop && !stat_handover && handover_reg && ho_drop_evt == (`MW_NCH'(1) << target));
  a_ho_drop_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) ho_drop_evt != '0 |=> ho_drop_evt == '0);
  a_ho_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) !(stat_handover && stat_ho_drop));
  a_detected_handover_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) done_evt && stat_detected && handover_reg && !stat_aborted
      |-> m_ho_valid || ho_drop_evt != '0);
  a_detected_after_dwell :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      stat_detected
  ) |-> stat_state == `MW_ACQ_DWELL || done_evt);

  // capture request and first sample
  a_cap_req_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) cap_req |=> !cap_req);
  a_cap_req_state :
  assert property (@(posedge clk) disable iff (!rst_n) cap_req |-> stat_state == `MW_ACQ_CAPTURE ||
      stat_state == `MW_ACQ_DWELL);
  a_capture_tick :
  assert property (@(posedge clk) disable iff (!rst_n) cap_wait_reg && smp_valid && !cap_req_reg && !abort_go
      |=> cap_tick == first_tick && res_capt_tick == first_tick);

  // passes
  a_pass_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_pass_valid && !m_pass_ready |=> abort_go ||
      m_pass_valid && $stable(
      pass_fields
  ));
  a_pass_k0_range :
  assert property (@(posedge clk) disable iff (!rst_n) m_pass_valid |-> m_pass_k0 < `MW_ACQ_PHASES);
  a_pass_main_bins :
  assert property (@(posedge clk) disable iff (!rst_n) m_pass_valid && m_pass_main |->
      m_pass_tag < BINS && m_pass_first == (m_pass_tag == 0) && m_pass_last == (m_pass_tag == BINS - 1));
  a_pass_dwell_bins :
  assert property (@(posedge clk) disable iff (!rst_n) m_pass_valid && !m_pass_main |->
      m_pass_tag == dwell_passes && m_pass_first == (m_pass_tag == 0) && m_pass_last == (m_pass_tag == 2));
  a_main_pass_count :
  assert property (@(posedge clk) disable iff (!rst_n) take && m_pass_main && !noise_clear |-> main_passes < MainPasses);
  a_main_search_whole :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      in_search
  ) && !done_evt |-> main_passes == MainPasses);
  a_clears_together :
  assert property (@(posedge clk) disable iff (!rst_n) noise_clear == peak_clear);

  // propagation
  a_prop_one :
  assert property (@(posedge clk) disable iff (!rst_n) prop_start |-> stat_state == `MW_ACQ_DWELL && !prop_done);


  // handover start tick: t_h + 5 L and every step from the handover sample to
  // the clock before the record; the transmit-epoch tick without the steps
  localparam logic [3:0] HandoverSample = 4'd10;
  localparam int TickW = `MW_TICK_W;
  logic [TickW-1:0] ho_base;
  logic [TickW-1:0] ho_steps;
  logic [TickW-1:0] step_ext;

  assign step_ext = tstep_stb ? TickW'(signed'(tstep_ticks)) : '0;

  always_ff @(posedge clk) begin
    if (state_reg == HandoverSample && smp_valid) begin
      ho_base  <= tick + TickW'(5 * `MW_ACQ_HO_LEAD);
      ho_steps <= step_ext;
    end else begin
      ho_steps <= ho_steps + step_ext;
    end
  end

  a_handover_start_tick :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_ho_valid || ho_drop_evt != '0 |-> m_ho_tick == ho_base + ho_steps);
  a_handover_tx_tick :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_ho_valid || ho_drop_evt != '0 |-> m_ho_tx_tick == ho_base - TickW'(80) * TickW'(m_ho_chip));

  // sample cadence from the first sample of the main capture to the handover
  // sample, kept here apart from the capture's own spacing count
  localparam logic [3:0] MainCapture = 4'd1;
  localparam logic [3:0] PeakTest = 4'd4;
  localparam logic [3:0] DwellTest = 4'd9;
  logic       sampled;
  logic [4:0] since;
  logic       window_slip;
  logic       ho_clean;

  wire        off_slot = smp_valid && (!sampled || since != `MW_CLKS_PER_SAMPLE);
  wire        main_first = state_reg == MainCapture && cap_wait_reg && smp_valid && !cap_req_reg;
  wire        slip_now = window_slip || off_slot;
  wire        ho_take = state_reg == HandoverSample && smp_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sampled     <= 1'b0;
      since       <= '0;
      window_slip <= 1'b0;
      ho_clean    <= 1'b0;
    end else begin
      if (smp_valid) begin
        sampled <= 1'b1;
        since   <= 5'd1;
      end else if (since != 5'd31) begin
        since <= since + 5'd1;
      end
      if (main_first) begin
        window_slip <= 1'b0;
      end else if (off_slot) begin
        window_slip <= 1'b1;
      end
      if (ho_take) begin
        ho_clean <= !slip_now;
      end
    end
  end

  a_slip_shadow :
  assert property (@(posedge clk) disable iff (!rst_n) slip_reg == window_slip);
  a_slip_no_handover :
  assert property (@(posedge clk) disable iff (!rst_n) m_ho_valid || ho_drop_evt != '0 |-> ho_clean);
  a_slip_no_detection :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(stat_detected) |-> !window_slip);
  a_slip_test_fails :
  assert property (@(posedge clk) disable iff (!rst_n) (state_reg == PeakTest || state_reg == DwellTest) && slip_now
      |=> state_reg == $past(
      state_reg
  ) || state_reg == MainCapture || idle);
  a_slip_ho_sample_fails :
  assert property (@(posedge clk) disable iff (!rst_n) ho_take && slip_now && !abort_go |=> !stat_detected &&
      !prop_start && (done_evt && !stat_aborted || state_reg == MainCapture && cap_req));

  // cover points
  c_slip_peak :
  cover property (@(posedge clk) disable iff (!rst_n) state_reg == PeakTest && slip_now ##1 state_reg == MainCapture);
  c_slip_dwell :
  cover property (@(posedge clk) disable iff (!rst_n) state_reg == DwellTest && slip_now ##1 !(state_reg == DwellTest));
  c_slip_ho_sample :
  cover property (@(posedge clk) disable iff (!rst_n) ho_take && slip_now && !abort_go);
  c_detected :
  cover property (@(posedge clk) disable iff (!rst_n) done_evt && stat_detected);
  c_missed :
  cover property (@(posedge clk) disable iff (!rst_n) done_evt && !stat_detected && !stat_aborted);
  c_detected_on_retry :
  cover property (@(posedge clk) disable iff (!rst_n) done_evt && stat_detected && stat_attempts > 1);
  c_aborted :
  cover property (@(posedge clk) disable iff (!rst_n) done_evt && stat_aborted);
  c_start_refused :
  cover property (@(posedge clk) disable iff (!rst_n) start_refused);
  c_start_at_done :
  cover property (@(posedge clk) disable iff (!rst_n) done_evt && start_ok);
  c_handover :
  cover property (@(posedge clk) disable iff (!rst_n) m_ho_valid);
  c_handover_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) |ho_drop_evt);
  c_step_in_search :
  cover property (@(posedge clk) disable iff (!rst_n) tstep_stb && !idle);

endmodule

bind mw_acq_ctrl mw_acq_ctrl_chk #(
    .GROUPS(GROUPS),
    .BINS  (BINS)
) u_mw_acq_ctrl_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .smp_valid       (smp_valid),
    .tick            (tick),
    .tstep_stb       (tstep_stb),
    .tstep_ticks     (tstep_ticks),
    .acq_start       (acq_start),
    .acq_abort       (acq_abort),
    .cfg_ch          (cfg_ch),
    .ch_enable       (ch_enable),
    .host_start_valid(host_start_valid),
    .host_start_ch   (host_start_ch),
    .host_code_wr    (host_code_wr),
    .host_code_ch    (host_code_ch),
    .start_ok        (start_ok),
    .start_refused   (start_refused),
    .abort_go        (abort_go),
    .idle            (idle),
    .state_reg       (state_reg),
    .attempts_max_reg(attempts_max_reg),
    .handover_reg    (handover_reg),
    .cap_wait_reg    (cap_wait_reg),
    .cap_req_reg     (cap_req_reg),
    .slip_reg        (slip_reg),
    .cap_req         (cap_req),
    .cap_tick        (cap_tick),
    .code_load       (code_load),
    .m_pass_valid    (m_pass_valid),
    .m_pass_ready    (m_pass_ready),
    .m_pass_k0       (m_pass_k0),
    .m_pass_word     (m_pass_word),
    .m_pass_tag      (m_pass_tag),
    .m_pass_first    (m_pass_first),
    .m_pass_last     (m_pass_last),
    .m_pass_main     (m_pass_main),
    .noise_clear     (noise_clear),
    .peak_clear      (peak_clear),
    .prop_start      (prop_start),
    .prop_done       (prop_done),
    .m_ho_valid      (m_ho_valid),
    .m_ho_ch         (m_ho_ch),
    .m_ho_chip       (m_ho_chip),
    .m_ho_tx_tick    (m_ho_tx_tick),
    .m_ho_tick       (m_ho_tick),
    .ho_drop_evt     (ho_drop_evt),
    .done_evt        (done_evt),
    .stat_busy       (stat_busy),
    .stat_done       (stat_done),
    .stat_detected   (stat_detected),
    .stat_aborted    (stat_aborted),
    .stat_handover   (stat_handover),
    .stat_refused    (stat_refused),
    .stat_ho_drop    (stat_ho_drop),
    .stat_attempts   (stat_attempts),
    .stat_state      (stat_state),
    .res_peak        (res_peak),
    .res_noise       (res_noise),
    .res_dwell_peak  (res_dwell_peak),
    .res_capt_tick   (res_capt_tick),
    .res_clocks      (res_clocks)
);
