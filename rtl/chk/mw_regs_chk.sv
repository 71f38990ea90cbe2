`include "mw_defs.vh"

module mw_regs_chk (
    input logic clk,
    input logic rst_n,

    input logic                  s_apb_psel,
    input logic                  s_apb_penable,
    input logic                  s_apb_pwrite,
    input logic [`MW_APB_AW-1:0] s_apb_paddr,
    input logic [          31:0] s_apb_pwdata,
    input logic [          31:0] s_apb_prdata,
    input logic                  s_apb_pready,
    input logic                  s_apb_pslverr,
    input logic                  irq,

    input logic [`MW_IRQ_W-1:0] irq_status_reg,
    input logic [`MW_IRQ_W-1:0] irq_enable_reg,
    input logic [`MW_IRQ_W-1:0] irq_events,
    input logic [`MW_IRQ_W-1:0] irq_clear,

    input logic m_code_rd,
    input logic m_code_rvalid,

    input logic acq_start,
    input logic acq_abort,

    input logic [`MW_NCH-1:0] ho_drop_evt,
    input logic [`MW_NCH-1:0] acq_ho_drop_evt
);

  localparam logic [`MW_APB_AW-1:0] CMD_ADDR = `MW_REG_CH_BASE | {8'h00, `MW_CH_CMD};

  logic [`MW_APB_AW-1:0] word_addr;
  logic setup;
  logic code_read;
  logic acq_unmapped;
  logic acq_cmd_done;
  logic code_read_open;

  assign word_addr = {s_apb_paddr[`MW_APB_AW-1:2], 2'b00};
  assign setup = s_apb_psel && !s_apb_penable;
  assign code_read = !s_apb_pwrite && (word_addr >= `MW_REG_CODE_BASE) && (word_addr <= `MW_REG_CODE_LAST);
  assign acq_unmapped = (word_addr > `MW_REG_ACQ_CLOCKS) && (word_addr <= `MW_REG_ACQ_LAST);
  assign acq_cmd_done = s_apb_pready && s_apb_pwrite && !s_apb_pslverr && word_addr == `MW_REG_ACQ_CMD;

  // host code read waiting for the bank
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      code_read_open <= 1'b0;
    end else if (m_code_rd) begin
      code_read_open <= !m_code_rvalid;
    end else if (m_code_rvalid) begin
      code_read_open <= 1'b0;
    end
  end

  // reset
  a_pready_reset :
  assert property (@(posedge clk) !rst_n |-> !s_apb_pready);
  a_irq_reset :
  assert property (@(posedge clk) !rst_n |-> !irq);

  // response
  a_pslverr_with_pready :
  assert property (@(posedge clk) s_apb_pslverr |-> s_apb_pready);
  a_pready_in_access :
  assert property (@(posedge clk) s_apb_pready |-> s_apb_psel && s_apb_penable);
  a_prdata_stable :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$stable(
      s_apb_prdata
  ) |-> s_apb_pready);
  a_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n) setup && !code_read |=> s_apb_pready);
  a_code_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) setup && code_read |=> ##[0:15] s_apb_pready);
  a_acq_unmapped :
  assert property (@(posedge clk) disable iff (!rst_n) setup && acq_unmapped |=> s_apb_pslverr);
  a_acq_cmd_write_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      setup && !s_apb_pwrite && word_addr == `MW_REG_ACQ_CMD |=> s_apb_pslverr);
  a_id_read_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      setup && s_apb_pwrite && word_addr == `MW_REG_ID |=> s_apb_pslverr);
  a_cmd_write_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      setup && !s_apb_pwrite && word_addr == CMD_ADDR |=> s_apb_pslverr);
  a_period_range :
  assert property (@(posedge clk) disable iff (!rst_n) setup && s_apb_pwrite && word_addr ==
  `MW_REG_PERIOD
  && (s_apb_pwdata < `MW_PERIOD_MS_MIN || s_apb_pwdata > `MW_PERIOD_MS_MAX) |=> s_apb_pslverr);

  // requester side of the bus
  a_access_follows_setup :
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> s_apb_psel && s_apb_penable);
  a_access_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_psel && s_apb_penable && !s_apb_pready |=> s_apb_psel && s_apb_penable
      && $stable(
      s_apb_paddr
  ) && $stable(
      s_apb_pwrite
  ) && $stable(
      s_apb_pwdata
  ));

  // one host code read at a time
  a_code_read_single :
  assert property (@(posedge clk) disable iff (!rst_n) m_code_rd |-> !code_read_open);

  // write one to clear, with the event winning
  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < `MW_IRQ_W; bit_index = bit_index + 1) begin : g_w1c
      a_event_sets :
      assert property (@(posedge clk) disable iff (!rst_n)
          irq_events[bit_index] |=> irq_status_reg[bit_index]);
      a_clear :
      assert property (@(posedge clk) disable iff (!rst_n)
          irq_clear[bit_index] && !irq_events[bit_index] |=> !irq_status_reg[bit_index]);
      a_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          irq_status_reg[bit_index] && !irq_clear[bit_index] |=> irq_status_reg[bit_index]);
      a_no_spurious :
      assert property (@(posedge clk) disable iff (!rst_n)
          !irq_status_reg[bit_index] && !irq_events[bit_index] |=> !irq_status_reg[bit_index]);
    end
  endgenerate

  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status_reg & irq_enable_reg));

  // acquisition commands in the completing clock of an ACQ_CMD write
  a_acq_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      acq_start == (acq_cmd_done && s_apb_pwdata[`MW_ACQ_CMD_START]));
  a_acq_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      acq_abort == (acq_cmd_done && s_apb_pwdata[`MW_ACQ_CMD_ABORT]));

  // handover drops of the tracking bank and of acquisition
  a_handover_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
      irq_events[`MW_IRQ_HANDOVER_DROP] == |(ho_drop_evt | acq_ho_drop_evt));

  // cover points
  c_apb_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_apb_psel && s_apb_penable && s_apb_pready && s_apb_pslverr);
  c_irq_raised :
  cover property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && irq && !$past(irq));
  c_w1c_own_clock :
  cover property (@(posedge clk) disable iff (!rst_n) (irq_clear & irq_events) != '0);
  c_access_after_reset :
  cover property (@(posedge clk) !rst_n ##1 rst_n && setup);
  c_code_read_wait :
  cover property (@(posedge clk) disable iff (!rst_n) code_read_open && !m_code_rvalid);

endmodule

bind mw_regs mw_regs_chk u_mw_regs_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_apb_psel     (s_apb_psel),
    .s_apb_penable  (s_apb_penable),
    .s_apb_pwrite   (s_apb_pwrite),
    .s_apb_paddr    (s_apb_paddr),
    .s_apb_pwdata   (s_apb_pwdata),
    .s_apb_prdata   (s_apb_prdata),
    .s_apb_pready   (s_apb_pready),
    .s_apb_pslverr  (s_apb_pslverr),
    .irq            (irq),
    .irq_status_reg (irq_status_reg),
    .irq_enable_reg (irq_enable_reg),
    .irq_events     (irq_events),
    .irq_clear      (irq_clear),
    .m_code_rd      (m_code_rd),
    .m_code_rvalid  (m_code_rvalid),
    .acq_start      (acq_start),
    .acq_abort      (acq_abort),
    .ho_drop_evt    (ho_drop_evt),
    .acq_ho_drop_evt(acq_ho_drop_evt)
);
