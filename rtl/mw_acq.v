`include "mw_defs.vh"

module mw_acq #(
    parameter GROUPS = `MW_ACQ_GROUPS,
    parameter BINS   = `MW_ACQ_BINS,
    parameter MS     = `MW_ACQ_MS
) (
    input wire clk,
    input wire rst_n,

    input wire                  smp_valid,
    input wire [           1:0] smp_data,
    input wire [`MW_TICK_W-1:0] tick,
    input wire                  tstep_stb,
    input wire [`MW_STEP_W-1:0] tstep_ticks,

    input wire                 aid_valid,
    input wire [`MW_NCO_W-1:0] carr_aid,
    input wire [`MW_NCO_W-1:0] code_aid,

    input wire acq_start,
    input wire acq_abort,

    input wire [                  3:0] cfg_ch,
    input wire [  `MW_ACQ_SCALE_W-1:0] cfg_scale,
    input wire [`MW_ACQ_ATTEMPT_W-1:0] cfg_attempts,
    input wire                         cfg_handover,
    input wire [                 31:0] cfg_if,
    input wire [                 31:0] cfg_dopp,
    input wire [ `MW_ACQ_THRESH_W-1:0] cfg_ratio,
    input wire [ `MW_ACQ_THRESH_W-1:0] cfg_dwell,

    input wire [    `MW_NCH-1:0] ch_enable,
    input wire                   host_start_valid,
    input wire [            3:0] host_start_ch,
    input wire                   host_code_wr,
    input wire [`MW_CODE_AW-1:0] host_code_addr,

    output wire                   m_code_rd,
    output wire [`MW_CODE_AW-1:0] m_code_addr,
    input  wire                   m_code_rvalid,
    input  wire [           31:0] m_code_rdata,

    output wire                  m_ho_valid,
    output wire [           3:0] m_ho_ch,
    output wire [ `MW_NCO_W-1:0] m_ho_carr,
    output wire [ `MW_NCO_W-1:0] m_ho_code,
    output wire [`MW_CHIP_W-1:0] m_ho_chip,
    output wire [          31:0] m_ho_frac,
    output wire [`MW_TICK_W-1:0] m_ho_tx_tick,
    output wire [`MW_TICK_W-1:0] m_ho_tick,
    output wire [   `MW_NCH-1:0] ho_drop_evt,

    output wire done_evt,

    output wire                         stat_busy,
    output wire                         stat_done,
    output wire                         stat_detected,
    output wire                         stat_aborted,
    output wire                         stat_handover,
    output wire                         stat_refused,
    output wire                         stat_ho_drop,
    output wire [`MW_ACQ_ATTEMPT_W-1:0] stat_attempts,
    output wire [  `MW_ACQ_STATE_W-1:0] stat_state,

    output wire [ `MW_ACQ_CELL_W-1:0] res_peak,
    output wire [ `MW_ACQ_CELL_W-1:0] res_second,
    output wire [`MW_ACQ_PHASE_W-1:0] res_peak_phase,
    output wire [  `MW_ACQ_BIN_W-1:0] res_peak_bin,
    output wire [`MW_ACQ_NOISE_W-1:0] res_noise,
    output wire [ `MW_ACQ_CELL_W-1:0] res_dwell_peak,
    output wire [`MW_ACQ_PHASE_W-1:0] res_dwell_phase,
    output wire [ `MW_ACQ_DBIN_W-1:0] res_dwell_bin,
    output wire [     `MW_TICK_W-1:0] res_capt_tick,
    output wire [               31:0] res_clocks
);

  localparam integer PHASES = (GROUPS == 16) ? `MW_ACQ_PHASES : `MW_ACQ_TAPS * GROUPS;
  localparam [`MW_ACQ_PHASE_W:0] K = PHASES[`MW_ACQ_PHASE_W:0];
  localparam ACC_BUS_W = `MW_ACQ_TAPS * 2 * `MW_ACQ_ACC_W;

  // control
  wire                           abort;
  wire [                   31:0] run_if;
  wire [    `MW_ACQ_SCALE_W-1:0] run_scale;
  wire                           cap_req;
  wire                           cap_done;
  wire                           cap_busy;
  wire [         `MW_TICK_W-1:0] cap_tick;
  wire [          `MW_NCO_W-1:0] cap_carr_aid;
  wire [          `MW_NCO_W-1:0] cap_code_aid;
  wire [    `MW_ACQ_COUNT_W-1:0] smp_count;
  wire [    `MW_ACQ_COUNT_W-1:0] cap_start_count;
  wire                           off_cadence;
  wire                           code_load;
  wire [                    3:0] code_ch;
  wire                           code_ready;
  wire [         `MW_CHIP_W-1:0] code_chip;
  wire                           code_bit;

  // passes and dumps
  wire                           pass_valid;
  wire                           pass_ready;
  wire [    `MW_ACQ_PHASE_W-1:0] pass_k0;
  wire [                   31:0] pass_word;
  wire [      `MW_ACQ_BIN_W-1:0] pass_tag;
  wire                           pass_first;
  wire                           pass_last;
  wire                           pass_main;
  wire                           search_busy;
  wire                           dump_valid;
  wire [          ACC_BUS_W-1:0] dump_sums;
  wire                           dump_ms_first;
  wire                           dump_ms_last;
  wire [    `MW_ACQ_PHASE_W-1:0] dump_k0;
  wire [      `MW_ACQ_BIN_W-1:0] dump_tag;
  wire                           dump_first;
  wire                           dump_last;
  wire                           dump_main;

  // bin maxima, noise and peak
  wire                           noise_clear;
  wire                           max_valid;
  wire [      `MW_ACQ_TAP_W-1:0] max_tap;
  wire [      `MW_ACQ_PHASE_W:0] max_phase;
  wire [     `MW_ACQ_CELL_W-1:0] max_value;
  wire [      `MW_ACQ_BIN_W-1:0] max_tag;
  wire                           max_main;
  wire                           max_end;
  wire [    `MW_ACQ_NOISE_W-1:0] noise_sum;
  wire                           noncoh_busy;
  wire                           peak_clear;
  wire                           peak_done;
  wire [     `MW_ACQ_CELL_W-1:0] peak_value;
  wire [    `MW_ACQ_PHASE_W-1:0] peak_phase;
  wire [      `MW_ACQ_BIN_W-1:0] peak_bin;
  wire [     `MW_ACQ_CELL_W-1:0] second_value;

  // propagation
  wire                           prop_start;
  wire [    `MW_ACQ_PHASE_W-1:0] prop_k;
  wire [    `MW_ACQ_COUNT_W-1:0] prop_m;
  wire [          `MW_NCO_W-1:0] prop_dopp;
  wire [         `MW_TICK_W-1:0] prop_start_tick;
  wire                           prop_done;
  wire [         `MW_CHIP_W-1:0] prop_chip;
  wire [                   31:0] prop_frac;
  wire [    `MW_ACQ_PHASE_W-1:0] prop_half;
  wire [          `MW_NCO_W-1:0] prop_code_dopp;
  wire [          `MW_NCO_W-1:0] prop_carr_word;
  wire [          `MW_NCO_W-1:0] prop_code_word;
  wire [         `MW_TICK_W-1:0] prop_tx_tick;

  // front end and capture RAM
  wire                           fe_valid;
  wire                           fe_first;
  wire [                    1:0] fe_data;
  wire                           dec_valid;
  wire [      `MW_ACQ_SMP_W-1:0] dec_i;
  wire [      `MW_ACQ_SMP_W-1:0] dec_q;
  wire                           cap_ram_we;
  wire [    `MW_ACQ_CAPT_AW-1:0] cap_ram_addr;
  wire [`MW_ACQ_CAPT_WORD_W-1:0] cap_ram_wdata;
  wire                           search_ram_rd;
  wire [    `MW_ACQ_CAPT_AW-1:0] search_ram_addr;
  wire [`MW_ACQ_CAPT_WORD_W-1:0] ram_rdata;

  mw_acq_ctrl #(
      .GROUPS(GROUPS),
      .BINS  (BINS)
  ) u_ctrl (
      .clk             (clk),
      .rst_n           (rst_n),
      .smp_valid       (smp_valid),
      .tick            (tick),
      .tstep_stb       (tstep_stb),
      .tstep_ticks     (tstep_ticks),
      .acq_start       (acq_start),
      .acq_abort       (acq_abort),
      .cfg_ch          (cfg_ch),
      .cfg_scale       (cfg_scale),
      .cfg_attempts    (cfg_attempts),
      .cfg_handover    (cfg_handover),
      .cfg_if          (cfg_if),
      .cfg_dopp        (cfg_dopp),
      .cfg_ratio       (cfg_ratio),
      .cfg_dwell       (cfg_dwell),
      .ch_enable       (ch_enable),
      .host_start_valid(host_start_valid),
      .host_start_ch   (host_start_ch),
      .host_code_wr    (host_code_wr),
      .host_code_ch    (host_code_addr[`MW_CODE_AW-1:5]),
      .abort           (abort),
      .run_if          (run_if),
      .run_scale       (run_scale),
      .cap_req         (cap_req),
      .cap_done        (cap_done),
      .cap_tick        (cap_tick),
      .cap_start_count (cap_start_count),
      .smp_count       (smp_count),
      .off_cadence     (off_cadence),
      .code_load       (code_load),
      .code_ch         (code_ch),
      .code_ready      (code_ready),
      .m_pass_valid    (pass_valid),
      .m_pass_ready    (pass_ready),
      .m_pass_k0       (pass_k0),
      .m_pass_word     (pass_word),
      .m_pass_tag      (pass_tag),
      .m_pass_first    (pass_first),
      .m_pass_last     (pass_last),
      .m_pass_main     (pass_main),
      .search_busy     (search_busy),
      .noise_clear     (noise_clear),
      .m_max_valid     (max_valid),
      .m_max_tap       (max_tap),
      .m_max_phase     (max_phase),
      .m_max_value     (max_value),
      .m_max_tag       (max_tag),
      .m_max_main      (max_main),
      .m_max_end       (max_end),
      .noise_sum       (noise_sum),
      .noncoh_busy     (noncoh_busy),
      .peak_clear      (peak_clear),
      .peak_done       (peak_done),
      .peak_value      (peak_value),
      .peak_phase      (peak_phase),
      .peak_bin        (peak_bin),
      .second_value    (second_value),
      .prop_start      (prop_start),
      .prop_k          (prop_k),
      .prop_m          (prop_m),
      .prop_dopp       (prop_dopp),
      .prop_start_tick (prop_start_tick),
      .prop_done       (prop_done),
      .prop_chip       (prop_chip),
      .prop_frac       (prop_frac),
      .prop_half       (prop_half),
      .prop_carr_word  (prop_carr_word),
      .prop_code_word  (prop_code_word),
      .prop_tx_tick    (prop_tx_tick),
      .m_ho_valid      (m_ho_valid),
      .m_ho_ch         (m_ho_ch),
      .m_ho_carr       (m_ho_carr),
      .m_ho_code       (m_ho_code),
      .m_ho_chip       (m_ho_chip),
      .m_ho_frac       (m_ho_frac),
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
      .res_second      (res_second),
      .res_peak_phase  (res_peak_phase),
      .res_peak_bin    (res_peak_bin),
      .res_noise       (res_noise),
      .res_dwell_peak  (res_dwell_peak),
      .res_dwell_phase (res_dwell_phase),
      .res_dwell_bin   (res_dwell_bin),
      .res_capt_tick   (res_capt_tick),
      .res_clocks      (res_clocks)
  );

  mw_acq_capture #(
      .MS(MS)
  ) u_capture (
      .clk            (clk),
      .rst_n          (rst_n),
      .smp_valid      (smp_valid),
      .smp_data       (smp_data),
      .tick           (tick),
      .aid_valid      (aid_valid),
      .carr_aid       (carr_aid),
      .code_aid       (code_aid),
      .cap_req        (cap_req),
      .abort          (abort),
      .fe_valid       (fe_valid),
      .fe_first       (fe_first),
      .fe_data        (fe_data),
      .dec_valid      (dec_valid),
      .dec_i          (dec_i),
      .dec_q          (dec_q),
      .ram_we         (cap_ram_we),
      .ram_addr       (cap_ram_addr),
      .ram_wdata      (cap_ram_wdata),
      .cap_busy       (cap_busy),
      .cap_done       (cap_done),
      .cap_tick       (cap_tick),
      .cap_carr_aid   (cap_carr_aid),
      .cap_code_aid   (cap_code_aid),
      .smp_count      (smp_count),
      .cap_start_count(cap_start_count),
      .off_cadence    (off_cadence)
  );

  mw_acq_front u_front (
      .clk      (clk),
      .rst_n    (rst_n),
      .fe_valid (fe_valid),
      .fe_first (fe_first),
      .fe_data  (fe_data),
      .cfg_if   (run_if),
      .cfg_scale(run_scale),
      .dec_valid(dec_valid),
      .dec_i    (dec_i),
      .dec_q    (dec_q)
  );

  // the capture writes and the search reads never meet
  wire                       ram_en = cap_ram_we || search_ram_rd;
  wire [`MW_ACQ_CAPT_AW-1:0] ram_addr = cap_ram_we ? cap_ram_addr : search_ram_addr;

  mw_ram_1p #(
      .DEPTH     (1024),
      .WIDTH     (`MW_ACQ_CAPT_WORD_W),
      .ADDR_WIDTH(`MW_ACQ_CAPT_AW)
  ) u_capture_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (cap_ram_we),
      .addr (ram_addr),
      .wdata(cap_ram_wdata),
      .rdata(ram_rdata)
  );

  mw_acq_code u_code (
      .clk          (clk),
      .rst_n        (rst_n),
      .load         (code_load),
      .ch           (code_ch),
      .abort        (abort),
      .m_code_rd    (m_code_rd),
      .m_code_addr  (m_code_addr),
      .m_code_rvalid(m_code_rvalid),
      .m_code_rdata (m_code_rdata),
      .ready        (code_ready),
      .chip         (code_chip),
      .chip_bit     (code_bit)
  );

  mw_acq_search #(
      .MS(MS)
  ) u_search (
      .clk          (clk),
      .rst_n        (rst_n),
      .abort        (abort),
      .s_pass_valid (pass_valid),
      .s_pass_ready (pass_ready),
      .s_pass_k0    (pass_k0),
      .s_pass_word  (pass_word),
      .s_pass_tag   (pass_tag),
      .s_pass_first (pass_first),
      .s_pass_last  (pass_last),
      .s_pass_main  (pass_main),
      .code_chip    (code_chip),
      .code_bit     (code_bit),
      .ram_rd       (search_ram_rd),
      .ram_addr     (search_ram_addr),
      .ram_rdata    (ram_rdata),
      .dump_valid   (dump_valid),
      .dump_sums    (dump_sums),
      .dump_ms_first(dump_ms_first),
      .dump_ms_last (dump_ms_last),
      .dump_k0      (dump_k0),
      .dump_tag     (dump_tag),
      .dump_first   (dump_first),
      .dump_last    (dump_last),
      .dump_main    (dump_main),
      .busy         (search_busy)
  );

  mw_acq_noncoh #(
      .GROUPS(GROUPS)
  ) u_noncoh (
      .clk          (clk),
      .rst_n        (rst_n),
      .abort        (abort),
      .noise_clear  (noise_clear),
      .dump_valid   (dump_valid),
      .dump_sums    (dump_sums),
      .dump_ms_first(dump_ms_first),
      .dump_ms_last (dump_ms_last),
      .dump_k0      (dump_k0),
      .dump_tag     (dump_tag),
      .dump_first   (dump_first),
      .dump_last    (dump_last),
      .dump_main    (dump_main),
      .m_max_valid  (max_valid),
      .m_max_tap    (max_tap),
      .m_max_phase  (max_phase),
      .m_max_value  (max_value),
      .m_max_tag    (max_tag),
      .m_max_main   (max_main),
      .m_max_end    (max_end),
      .noise_sum    (noise_sum),
      .busy         (noncoh_busy)
  );

  // main passes only
  wire peak_valid = max_valid && max_main;

  mw_acq_peak #(
      .K(K)
  ) u_peak (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (peak_clear),
      .s_valid     (peak_valid),
      .s_phase     (max_phase),
      .s_value     (max_value),
      .s_tag       (max_tag),
      .done        (peak_done),
      .peak_value  (peak_value),
      .peak_phase  (peak_phase),
      .peak_bin    (peak_bin),
      .second_value(second_value)
  );

  // seen by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_status = ^{cap_busy, prop_code_dopp};
  /* verilator lint_on UNUSEDSIGNAL */

  // only the channel of a host code write counts
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_code_word = ^host_code_addr[4:0];
  /* verilator lint_on UNUSEDSIGNAL */

  mw_acq_prop u_prop (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (prop_start),
      .k         (prop_k),
      .m         (prop_m),
      .dopp      (prop_dopp),
      .if_word   (run_if),
      .carr_aid  (cap_carr_aid),
      .code_aid  (cap_code_aid),
      .start_tick(prop_start_tick),
      .done      (prop_done),
      .chip      (prop_chip),
      .frac      (prop_frac),
      .half      (prop_half),
      .code_dopp (prop_code_dopp),
      .carr_word (prop_carr_word),
      .code_word (prop_code_word),
      .tx_tick   (prop_tx_tick)
  );

endmodule
