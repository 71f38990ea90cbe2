`include "mw_defs.vh"

module mw_acq_chk #(
    parameter MS = `MW_ACQ_MS
) (
    input logic clk,
    input logic rst_n,

    input logic       acq_start,
    input logic       acq_abort,
    input logic [3:0] cfg_ch,
    input logic       stat_busy,
    input logic       done_evt,
    input logic       abort,

    input logic                       cap_ram_we,
    input logic [`MW_ACQ_CAPT_AW-1:0] cap_ram_addr,
    input logic                       search_ram_rd,
    input logic [`MW_ACQ_CAPT_AW-1:0] search_ram_addr,
    input logic                       cap_busy,
    input logic                       search_busy,
    input logic                       noncoh_busy,

    input logic                   pass_valid,
    input logic                   code_ready,
    input logic                   peak_valid,
    input logic                   max_main,
    input logic                   m_code_rd,
    input logic [`MW_CODE_AW-1:0] m_code_addr,
    input logic                   m_code_rvalid,
    input logic                   m_ho_valid,
    input logic                   stat_handover,

    input logic                 prop_done,
    input logic [`MW_NCO_W-1:0] prop_code_dopp,
    input logic [`MW_NCO_W-1:0] prop_code_word,
    input logic [`MW_NCO_W-1:0] cap_code_aid
);

  localparam int Words = (`MW_ACQ_MS_SAMPLES * MS + `MW_ACQ_DECIM - 1) / `MW_ACQ_DECIM;
  localparam int Depth = 1 << `MW_ACQ_CAPT_AW;

  // capture words written since the accepted start
  logic [Depth-1:0] written;

  wire start_ok = acq_start && !acq_abort && (!stat_busy || done_evt) && cfg_ch <= 4'd11;

  always_ff @(posedge clk) begin
    if (!rst_n || start_ok) begin
      written <= '0;
    end else if (cap_ram_we) begin
      written[cap_ram_addr] <= 1'b1;
    end
  end

  // capture RAM port
  a_ram_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(cap_ram_we && search_ram_rd));
  a_read_written :
  assert property (@(posedge clk) disable iff (!rst_n) search_ram_rd |-> written[search_ram_addr]);
  a_read_not_capturing :
  assert property (@(posedge clk) disable iff (!rst_n) search_ram_rd |-> !cap_busy);
  a_write_not_searching :
  assert property (@(posedge clk) disable iff (!rst_n) cap_ram_we |-> !search_busy);
  a_write_in_capture :
  assert property (@(posedge clk) disable iff (!rst_n) cap_ram_we |-> cap_ram_addr < Words);
  a_read_in_capture :
  assert property (@(posedge clk) disable iff (!rst_n) search_ram_rd |-> search_ram_addr < Words);

  // passes, peak stream and abort
  a_pass_code_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pass_valid |-> code_ready);
  a_peak_main_only :
  assert property (@(posedge clk) disable iff (!rst_n) peak_valid |-> max_main);
  a_abort_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) abort |=> !cap_busy && !search_busy && !noncoh_busy);
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !stat_busy |-> !cap_busy && !search_busy && !noncoh_busy);

  // code reads
  a_code_request_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_code_rd && !m_code_rvalid |=>
      m_code_rd && $stable(
      m_code_addr
  ));
  a_code_channel :
  assert property (@(posedge clk) disable iff (!rst_n) m_code_rd |-> m_code_addr[`MW_CODE_AW-1:5] <= 4'd11);

  // handover
  a_ho_status :
  assert property (@(posedge clk) disable iff (!rst_n) m_ho_valid |-> stat_handover);
  a_ho_code_word :
  assert property (@(posedge clk) disable iff (!rst_n) prop_done |->
      prop_code_word == `MW_ACQ_CODE_NOMINAL + prop_code_dopp - cap_code_aid);

  // cover points
  c_code_read_in_capture :
  cover property (@(posedge clk) disable iff (!rst_n) m_code_rd && cap_busy);

endmodule

bind mw_acq mw_acq_chk #(
    .MS(MS)
) u_mw_acq_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .acq_start      (acq_start),
    .acq_abort      (acq_abort),
    .cfg_ch         (cfg_ch),
    .stat_busy      (stat_busy),
    .done_evt       (done_evt),
    .abort          (abort),
    .cap_ram_we     (cap_ram_we),
    .cap_ram_addr   (cap_ram_addr),
    .search_ram_rd  (search_ram_rd),
    .search_ram_addr(search_ram_addr),
    .cap_busy       (cap_busy),
    .search_busy    (search_busy),
    .noncoh_busy    (noncoh_busy),
    .pass_valid     (pass_valid),
    .code_ready     (code_ready),
    .peak_valid     (peak_valid),
    .max_main       (max_main),
    .m_code_rd      (m_code_rd),
    .m_code_addr    (m_code_addr),
    .m_code_rvalid  (m_code_rvalid),
    .m_ho_valid     (m_ho_valid),
    .stat_handover  (stat_handover),
    .prop_done      (prop_done),
    .prop_code_dopp (prop_code_dopp),
    .prop_code_word (prop_code_word),
    .cap_code_aid   (cap_code_aid)
);
