`include "mw_defs.vh"

module mw_acq_code_chk (
    input logic clk,
    input logic rst_n,

    input logic                   load,
    input logic                   abort,
    input logic                   m_code_rd,
    input logic [`MW_CODE_AW-1:0] m_code_addr,
    input logic                   m_code_rvalid,
    input logic                   ready,

    input logic       loading_reg,
    input logic [4:0] word_reg,
    input logic       stale_reg,
    input logic       word_used
);

  // reset
  a_code_reset :
  assert property (@(posedge clk) !rst_n |=> !m_code_rd && !ready && !loading_reg);

  // one request, held with its address until its data return
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_code_rd && !m_code_rvalid |=> m_code_rd && $stable(
      m_code_addr
  ));
  a_request_ends :
  assert property (@(posedge clk) disable iff (!rst_n) m_code_rd && m_code_rvalid |=> !m_code_rd);
  a_request_in_region :
  assert property (@(posedge clk) disable iff (!rst_n) m_code_rd |-> m_code_addr < `MW_CODE_WORDS);

  // a stale return is never written
  a_stale_discarded :
  assert property (@(posedge clk) disable iff (!rst_n) stale_reg |-> !word_used);
  a_stale_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) stale_reg |-> m_code_rd);
  a_new_request_after_return :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(m_code_rd) |-> !stale_reg);

  // words of the current load in order
  a_word_matches_address :
  assert property (@(posedge clk) disable iff (!rst_n) word_used |-> m_code_addr[4:0] == word_reg);
  a_load_clears_ready :
  assert property (@(posedge clk) disable iff (!rst_n) load |=> !ready && loading_reg);
  a_abort_stops :
  assert property (@(posedge clk) disable iff (!rst_n) abort && !load |=> !loading_reg);
  a_ready_after_last_word :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      ready
  ) |-> $past(
      word_used && word_reg == 5'd31
  ));
  a_ready_not_loading :
  assert property (@(posedge clk) disable iff (!rst_n) ready |-> !loading_reg);

endmodule

bind mw_acq_code mw_acq_code_chk u_mw_acq_code_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .load         (load),
    .abort        (abort),
    .m_code_rd    (m_code_rd),
    .m_code_addr  (m_code_addr),
    .m_code_rvalid(m_code_rvalid),
    .ready        (ready),
    .loading_reg  (loading_reg),
    .word_reg     (word_reg),
    .stale_reg    (stale_reg),
    .word_used    (word_used)
);
