`include "mw_defs.vh"

module loop_update_tb (
    input wire clk,
    input wire rst_n,

    input wire [2:0] new_dump,
    input wire [2:0] restart,
    input wire       dump_first,

    input wire [ `MW_ACC_W-1:0] dump_ie,
    input wire [ `MW_ACC_W-1:0] dump_qe,
    input wire [ `MW_ACC_W-1:0] dump_ip,
    input wire [ `MW_ACC_W-1:0] dump_qp,
    input wire [ `MW_ACC_W-1:0] dump_il,
    input wire [ `MW_ACC_W-1:0] dump_ql,
    input wire [`MW_TICK_W-1:0] dump_tx_tick,
    input wire [ `MW_NCO_W-1:0] dump_init_code,

    input wire [`MW_GAIN_W-1:0] cfg_pll_k1,
    input wire [`MW_GAIN_W-1:0] cfg_pll_k2,
    input wire [`MW_GAIN_W-1:0] cfg_pll_k3,
    input wire [`MW_GAIN_W-1:0] cfg_fll_k1,
    input wire [`MW_GAIN_W-1:0] cfg_fll_k2,
    input wire [`MW_GAIN_W-1:0] cfg_dll_k,
    input wire [          31:0] cfg_lock,
    input wire [          31:0] cfg_cn0,
    input wire [           2:0] cfg_nav_raw
);

  localparam NCH = 3;
  localparam GEN_W = `MW_GEN_W;
  localparam CH_W = `MW_CH_W;
  localparam BUDGET = 400;
  localparam STATE_WORDS = 21;
  localparam TAG_WORD = STATE_WORDS - 1;

  // service states of the engine
  localparam [2:0] SV_IDLE = 3'd0;
  localparam [2:0] SV_SELECT = 3'd1;
  localparam [2:0] SV_CAPTURE = 3'd2;
  localparam [2:0] SV_READ = 3'd3;
  localparam [2:0] SV_RUN = 3'd4;
  localparam [2:0] SV_COMMIT = 3'd5;
  localparam [2:0] SV_WRITE = 3'd6;
  localparam [2:0] SV_RECORD = 3'd7;

  reg init_reg = 1'b1;
  always @(posedge clk) init_reg <= 1'b0;
  always @(*) if (init_reg) assume (!rst_n);

  // bank: generations, dump registers and their registered read mux
  reg [NCH-1:0] pending_reg;
  reg [GEN_W-1:0] gen_reg[0:NCH-1];
  reg [GEN_W-1:0] dump_gen_reg[0:NCH-1];
  reg [CH_W-1:0] sel_prev_reg;
  wire [CH_W-1:0] dump_sel;
  wire dump_ack;
  wire [NCH*GEN_W-1:0] ch_gen = {gen_reg[2], gen_reg[1], gen_reg[0]};
  wire sel_ok = sel_prev_reg < NCH;
  wire [GEN_W-1:0] mux_gen = sel_ok ? dump_gen_reg[sel_prev_reg[1:0]] : {GEN_W{1'b0}};

  // every channel's init carrier word carries its own tag, channel + 1
  wire [`MW_NCO_W-1:0] mux_init_carr = {{(`MW_NCO_W - CH_W) {1'b0}}, sel_prev_reg} + 1'b1;

  integer channel;
  always @(posedge clk) begin
    sel_prev_reg <= dump_sel;
    if (!rst_n) begin
      pending_reg <= {NCH{1'b0}};
      for (channel = 0; channel < NCH; channel = channel + 1) begin
        gen_reg[channel] <= {GEN_W{1'b0}};
        dump_gen_reg[channel] <= {GEN_W{1'b0}};
      end
    end else begin
      for (channel = 0; channel < NCH; channel = channel + 1) begin
        if (new_dump[channel]) begin
          pending_reg[channel]  <= 1'b1;
          dump_gen_reg[channel] <= gen_reg[channel];
        end else if (dump_ack && dump_sel == channel) begin
          pending_reg[channel] <= 1'b0;
        end
        if (restart[channel]) gen_reg[channel] <= gen_reg[channel] + 1'b1;
      end
    end
  end

  wire                     upd_valid;
  wire [         CH_W-1:0] upd_ch;
  wire [        GEN_W-1:0] upd_gen;
  wire [    `MW_NCO_W-1:0] upd_carr;
  wire [    `MW_NCO_W-1:0] upd_code;
  wire                     rec_valid;
  wire                     rec_first;
  wire [             31:0] rec_data;
  wire [          NCH-1:0] ch_lock;
  wire [          NCH-1:0] ch_fll;
  wire [          NCH-1:0] ch_bitsync;
  wire [NCH*`MW_CN0_W-1:0] ch_cn0;
  wire [          NCH-1:0] lock_lost_evt;

  mw_loop_engine #(
      .NCH(NCH)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .dump_pending    (pending_reg),
      .m_dump_sel      (dump_sel),
      .m_dump_ack      (dump_ack),
      .m_dump_ie       (dump_ie),
      .m_dump_qe       (dump_qe),
      .m_dump_ip       (dump_ip),
      .m_dump_qp       (dump_qp),
      .m_dump_il       (dump_il),
      .m_dump_ql       (dump_ql),
      .m_dump_tx_tick  (dump_tx_tick),
      .m_dump_gen      (mux_gen),
      .m_dump_first    (dump_first),
      .m_dump_init_carr(mux_init_carr),
      .m_dump_init_code(dump_init_code),
      .m_upd_valid     (upd_valid),
      .m_upd_ch        (upd_ch),
      .m_upd_gen       (upd_gen),
      .m_upd_carr      (upd_carr),
      .m_upd_code      (upd_code),
      .ch_gen          (ch_gen),
      .cfg_pll_k1      (cfg_pll_k1),
      .cfg_pll_k2      (cfg_pll_k2),
      .cfg_pll_k3      (cfg_pll_k3),
      .cfg_fll_k1      (cfg_fll_k1),
      .cfg_fll_k2      (cfg_fll_k2),
      .cfg_dll_k       (cfg_dll_k),
      .cfg_lock        (cfg_lock),
      .cfg_cn0         (cfg_cn0),
      .cfg_nav_raw     (cfg_nav_raw),
      .m_rec_valid     (rec_valid),
      .m_rec_first     (rec_first),
      .m_rec_data      (rec_data),
      .ch_lock         (ch_lock),
      .ch_fll          (ch_fll),
      .ch_bitsync      (ch_bitsync),
      .ch_cn0          (ch_cn0),
      .lock_lost_evt   (lock_lost_evt)
  );

  // open service, as seen at the ports
  reg              open_reg;
  reg              stale_reg;
  reg  [ CH_W-1:0] open_ch_reg;
  reg  [GEN_W-1:0] open_gen_reg;
  reg  [      9:0] age_reg;

  wire [GEN_W-1:0] sel_gen = (dump_sel < NCH) ? gen_reg[dump_sel[1:0]] : {GEN_W{1'b0}};
  wire [GEN_W-1:0] open_ch_gen = (open_ch_reg < NCH) ? gen_reg[open_ch_reg[1:0]] : {GEN_W{1'b0}};
  wire [GEN_W-1:0] upd_ch_gen = (upd_ch < NCH) ? gen_reg[upd_ch[1:0]] : {GEN_W{1'b0}};

  // a restart from the capture clock on makes the open service stale, even when
  // sixteen restarts bring the generation back
  wire             sel_restart = (dump_sel < NCH) && restart[dump_sel[1:0]];
  wire             open_restart = (open_ch_reg < NCH) && restart[open_ch_reg[1:0]];

  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg     <= 1'b0;
      stale_reg    <= 1'b0;
      open_ch_reg  <= {CH_W{1'b0}};
      open_gen_reg <= {GEN_W{1'b0}};
      age_reg      <= 10'd0;
    end else if (dump_ack) begin
      open_reg     <= (mux_gen == sel_gen);
      stale_reg    <= sel_restart;
      open_ch_reg  <= dump_sel;
      open_gen_reg <= mux_gen;
      age_reg      <= 10'd1;
    end else begin
      if (upd_valid) open_reg <= 1'b0;
      if (open_reg && open_restart) stale_reg <= 1'b1;
      if (age_reg != 10'd1023) age_reg <= age_reg + 10'd1;
    end
  end

  // channels written since reset, and updated since their last restart
  reg [  NCH-1:0] written_reg;
  reg [  NCH-1:0] updated_reg;
  reg [GEN_W-1:0] gen_prev_reg[0:NCH-1];
  always @(posedge clk) begin
    for (channel = 0; channel < NCH; channel = channel + 1) begin
      gen_prev_reg[channel] <= gen_reg[channel];
    end
    if (!rst_n) begin
      written_reg <= {NCH{1'b0}};
      updated_reg <= {NCH{1'b0}};
    end else begin
      for (channel = 0; channel < NCH; channel = channel + 1) begin
        if (upd_valid && upd_ch == channel) written_reg[channel] <= 1'b1;
        if (restart[channel]) updated_reg[channel] <= 1'b0;
        else if (upd_valid && upd_ch == channel) updated_reg[channel] <= 1'b1;
      end
    end
  end

  wire cordic_busy = dut.u_seq.u_cordic.busy_reg;
  wire [3:0] cordic_iter = dut.u_seq.u_cordic.iter_reg;
  wire div_busy = dut.u_seq.u_div.busy_reg;
  wire [5:0] div_count = dut.u_seq.u_div.count_reg;
  wire in_service = (dut.service_reg == SV_READ) || (dut.service_reg == SV_RUN)
      || (dut.service_reg == SV_COMMIT);
  wire writing = (dut.service_reg == SV_WRITE);
  wire holds_dump = in_service || writing || (dut.service_reg == SV_RECORD);
  wire after_run = (dut.service_reg == SV_RUN && !dut.start_reg) || (dut.service_reg == SV_COMMIT)
      || writing;
  wire [7:0] served_base = dut.channel_reg * STATE_WORDS;
  wire [`MW_NCO_W-1:0] served_tag = {{(`MW_NCO_W - CH_W) {1'b0}}, dut.channel_reg} + 1'b1;

  always @(posedge clk) begin
    if (rst_n && !init_reg) begin
      // dump service
      assert (!dump_ack || (dump_sel < NCH && pending_reg[dump_sel[1:0]]));
      assert (!dump_ack || !open_reg || stale_reg);

      // one update per served dump, for the served channel and its generation
      assert (!upd_valid || (open_reg && upd_ch == open_ch_reg && upd_gen == open_gen_reg));
      assert (!upd_valid || upd_gen == upd_ch_gen);
      assert (!upd_valid || !stale_reg);
      assert (!(open_reg && !stale_reg) || open_ch_gen == open_gen_reg);

`ifdef LOOP_UPDATE_TIMING
      assert (!(open_reg && !stale_reg) || age_reg < BUDGET);
      assert (!(open_reg && !stale_reg) || in_service);
      assert ((dut.service_reg == SV_RUN) || (!cordic_busy && !div_busy));

      // The sequence is a fixed schedule. These invariants give the clocks since the capture clock
      // in each step, so k-induction closes; they follow the step list and change with it.
      if (dut.service_reg == SV_READ) assert (age_reg == 10'd1 + dut.word_reg);
      assert ((dut.service_reg != SV_COMMIT) || age_reg == 10'd215);
      if (dut.service_reg == SV_RUN) begin
        case (dut.u_seq.step_reg)
          7'd0: begin
            assert (dut.start_reg ? age_reg == 10'd23 : age_reg == 10'd214);
            assert (!cordic_busy);
            assert (!div_busy);
          end
          7'd1: begin
            assert (age_reg == 10'd24);
            assert (!cordic_busy);
            assert (!div_busy);
          end
          7'd2: begin
            assert (cordic_busy ? age_reg == 10'd25 + cordic_iter : age_reg == 10'd41);
            assert (!div_busy);
          end
          7'd3: begin
            assert (cordic_busy ? age_reg == 10'd42 + cordic_iter : age_reg == 10'd58);
            assert (!div_busy);
          end
          7'd4: begin
            assert (age_reg == 10'd59);
            assert (cordic_busy && age_reg == 10'd59 + cordic_iter);
            assert (!div_busy);
          end
          7'd5: begin
            assert (age_reg == 10'd60);
            assert (cordic_busy && age_reg == 10'd59 + cordic_iter);
            assert (!div_busy);
          end
          7'd6: begin
            assert (age_reg == 10'd61);
            assert (cordic_busy && age_reg == 10'd59 + cordic_iter);
            assert (!div_busy);
          end
          7'd7: begin
            assert (age_reg == 10'd62);
            assert (cordic_busy && age_reg == 10'd59 + cordic_iter);
            assert (div_busy && age_reg + div_count == 10'd110);
          end
          7'd8: begin
            assert (age_reg == 10'd63);
            assert (cordic_busy && age_reg == 10'd59 + cordic_iter);
            assert (div_busy && age_reg + div_count == 10'd110);
          end
          7'd9: begin
            assert (age_reg == 10'd64);
            assert (cordic_busy && age_reg == 10'd59 + cordic_iter);
            assert (div_busy && age_reg + div_count == 10'd110);
          end
          7'd10: begin
            assert (age_reg == 10'd65);
            assert (cordic_busy && age_reg == 10'd59 + cordic_iter);
            assert (div_busy && age_reg + div_count == 10'd110);
          end
          7'd11: begin
            assert (age_reg == 10'd66);
            assert (cordic_busy && age_reg == 10'd59 + cordic_iter);
            assert (div_busy && age_reg + div_count == 10'd110);
          end
          7'd12: begin
            assert (age_reg == 10'd67);
            assert (cordic_busy && age_reg == 10'd59 + cordic_iter);
            assert (div_busy && age_reg + div_count == 10'd110);
          end
          7'd13: begin
            assert (cordic_busy ? age_reg == 10'd59 + cordic_iter : age_reg == 10'd75);
            assert (div_busy && age_reg + div_count == 10'd110);
          end
          7'd14: begin
            assert (age_reg == 10'd76);
            assert (cordic_busy && age_reg == 10'd76 + cordic_iter);
            assert (div_busy && age_reg + div_count == 10'd110);
          end
          7'd15: begin
            assert (age_reg == 10'd77);
            assert (cordic_busy && age_reg == 10'd76 + cordic_iter);
            assert (div_busy && age_reg + div_count == 10'd110);
          end
          7'd16: begin
            assert (age_reg == 10'd78);
            assert (cordic_busy && age_reg == 10'd76 + cordic_iter);
            assert (div_busy && age_reg + div_count == 10'd110);
          end
          7'd17: begin
            assert (age_reg == 10'd79);
            assert (cordic_busy && age_reg == 10'd76 + cordic_iter);
            assert (div_busy && age_reg + div_count == 10'd110);
          end
          7'd18: begin
            assert (age_reg == 10'd80);
            assert (cordic_busy && age_reg == 10'd76 + cordic_iter);
            assert (div_busy && age_reg + div_count == 10'd110);
          end
          7'd19: begin
            assert (age_reg == 10'd81);
            assert (cordic_busy && age_reg == 10'd76 + cordic_iter);
            assert (div_busy && age_reg + div_count == 10'd110);
          end
          7'd20: begin
            assert (age_reg == 10'd82);
            assert (cordic_busy && age_reg == 10'd76 + cordic_iter);
            assert (div_busy && age_reg + div_count == 10'd110);
          end
          7'd21: begin
            assert (age_reg == 10'd83);
            assert (cordic_busy && age_reg == 10'd76 + cordic_iter);
            assert (div_busy && age_reg + div_count == 10'd110);
          end
          7'd22: begin
            assert (age_reg == 10'd84);
            assert (cordic_busy && age_reg == 10'd76 + cordic_iter);
            assert (div_busy && age_reg + div_count == 10'd110);
          end
          7'd23: begin
            assert (age_reg == 10'd85);
            assert (cordic_busy && age_reg == 10'd76 + cordic_iter);
            assert (div_busy && age_reg + div_count == 10'd110);
          end
          7'd24: begin
            assert (cordic_busy ? age_reg == 10'd76 + cordic_iter : age_reg == 10'd92);
            assert (div_busy && age_reg + div_count == 10'd110);
          end
          7'd25: begin
            assert (age_reg == 10'd93);
            assert (!cordic_busy);
            assert (div_busy && age_reg + div_count == 10'd110);
          end
          7'd26: begin
            assert (age_reg == 10'd94);
            assert (!cordic_busy);
            assert (div_busy && age_reg + div_count == 10'd110);
          end
          7'd27: begin
            assert (age_reg == 10'd95);
            assert (!cordic_busy);
            assert (div_busy && age_reg + div_count == 10'd110);
          end
          7'd28: begin
            assert (age_reg == 10'd96);
            assert (!cordic_busy);
            assert (div_busy && age_reg + div_count == 10'd110);
          end
          7'd29: begin
            assert (age_reg == 10'd97);
            assert (!cordic_busy);
            assert (div_busy && age_reg + div_count == 10'd110);
          end
          7'd30: begin
            assert (age_reg == 10'd98);
            assert (!cordic_busy);
            assert (div_busy && age_reg + div_count == 10'd110);
          end
          7'd31: begin
            assert (age_reg == 10'd99);
            assert (!cordic_busy);
            assert (div_busy && age_reg + div_count == 10'd110);
          end
          7'd32: begin
            assert (age_reg == 10'd100);
            assert (!cordic_busy);
            assert (div_busy && age_reg + div_count == 10'd110);
          end
          7'd33: begin
            assert (age_reg == 10'd101);
            assert (!cordic_busy);
            assert (div_busy && age_reg + div_count == 10'd110);
          end
          7'd34: begin
            assert (age_reg == 10'd102);
            assert (!cordic_busy);
            assert (div_busy && age_reg + div_count == 10'd110);
          end
          7'd35: begin
            assert (age_reg == 10'd103);
            assert (!cordic_busy);
            assert (div_busy && age_reg + div_count == 10'd110);
          end
          7'd36: begin
            assert (age_reg == 10'd104);
            assert (!cordic_busy);
            assert (div_busy && age_reg + div_count == 10'd110);
          end
          7'd37: begin
            assert (age_reg == 10'd105);
            assert (!cordic_busy);
            assert (div_busy && age_reg + div_count == 10'd110);
          end
          7'd38: begin
            assert (age_reg == 10'd106);
            assert (!cordic_busy);
            assert (div_busy && age_reg + div_count == 10'd110);
          end
          7'd39: begin
            assert (age_reg == 10'd107);
            assert (!cordic_busy);
            assert (div_busy && age_reg + div_count == 10'd110);
          end
          7'd40: begin
            assert (age_reg == 10'd108);
            assert (!cordic_busy);
            assert (div_busy && age_reg + div_count == 10'd110);
          end
          7'd41: begin
            assert (age_reg == 10'd109);
            assert (!cordic_busy);
            assert (div_busy && age_reg + div_count == 10'd110);
          end
          7'd42: begin
            assert (age_reg == 10'd110);
            assert (!cordic_busy);
            assert (!div_busy);
          end
          7'd43: begin
            assert (age_reg == 10'd111);
            assert (!cordic_busy);
            assert (!div_busy);
          end
          7'd44: begin
            assert (age_reg == 10'd112);
            assert (!cordic_busy);
            assert (!div_busy);
          end
          7'd45: begin
            assert (age_reg == 10'd113);
            assert (!cordic_busy);
            assert (!div_busy);
          end
          7'd46: begin
            assert (age_reg == 10'd114);
            assert (!cordic_busy);
            assert (div_busy && age_reg + div_count == 10'd162);
          end
          7'd47: begin
            assert (age_reg == 10'd115);
            assert (!cordic_busy);
            assert (div_busy && age_reg + div_count == 10'd162);
          end
          7'd48: begin
            assert (age_reg == 10'd116);
            assert (!cordic_busy);
            assert (div_busy && age_reg + div_count == 10'd162);
          end
          7'd49: begin
            assert (age_reg == 10'd117);
            assert (!cordic_busy);
            assert (div_busy && age_reg + div_count == 10'd162);
          end
          7'd50: begin
            assert (age_reg == 10'd118);
            assert (!cordic_busy);
            assert (div_busy && age_reg + div_count == 10'd162);
          end
          7'd51: begin
            assert (age_reg == 10'd119);
            assert (!cordic_busy);
            assert (div_busy && age_reg + div_count == 10'd162);
          end
          7'd52: begin
            assert (age_reg == 10'd120);
            assert (!cordic_busy);
            assert (div_busy && age_reg + div_count == 10'd162);
          end
          7'd53: begin
            assert (age_reg == 10'd121);
            assert (!cordic_busy);
            assert (div_busy && age_reg + div_count == 10'd162);
          end
          7'd54: begin
            assert (age_reg == 10'd122);
            assert (!cordic_busy);
            assert (div_busy && age_reg + div_count == 10'd162);
          end
          7'd55: begin
            assert (age_reg == 10'd123);
            assert (!cordic_busy);
            assert (div_busy && age_reg + div_count == 10'd162);
          end
          7'd56: begin
            assert (age_reg == 10'd124);
            assert (!cordic_busy);
            assert (div_busy && age_reg + div_count == 10'd162);
          end
          7'd57: begin
            assert (age_reg == 10'd125);
            assert (!cordic_busy);
            assert (div_busy && age_reg + div_count == 10'd162);
          end
          7'd58: begin
            assert (age_reg == 10'd126);
            assert (!cordic_busy);
            assert (div_busy && age_reg + div_count == 10'd162);
          end
          7'd59: begin
            assert (age_reg == 10'd127);
            assert (!cordic_busy);
            assert (div_busy && age_reg + div_count == 10'd162);
          end
          7'd60: begin
            assert (!cordic_busy);
            assert (div_busy ? age_reg + div_count == 10'd162 : age_reg == 10'd162);
          end
          7'd61: begin
            assert (age_reg == 10'd163);
            assert (!cordic_busy);
            assert (div_busy && age_reg + div_count == 10'd211);
          end
          7'd62: begin
            assert (age_reg == 10'd164);
            assert (!cordic_busy);
            assert (div_busy && age_reg + div_count == 10'd211);
          end
          7'd63: begin
            assert (!cordic_busy);
            assert (div_busy ? age_reg + div_count == 10'd211 : age_reg == 10'd211);
          end
          7'd64: begin
            assert (age_reg == 10'd212);
            assert (!cordic_busy);
            assert (!div_busy);
          end
          7'd65: begin
            assert (age_reg == 10'd213);
            assert (!cordic_busy);
            assert (!div_busy);
          end
          default: assert (1'b0);
        endcase
      end
`endif

      // state written for the served channel only, and each channel's state stays its own
      for (channel = 0; channel < NCH; channel = channel + 1) begin
        assert (!(dut.commit && dut.channel_onehot[channel]) || (upd_valid && upd_ch == channel));
        assert (!written_reg[channel] || (writing && dut.channel_reg == channel)
            || dut.u_state_ram.g_flops.mem[channel*STATE_WORDS+TAG_WORD] == channel + 1);
        assert (!dut.valid_reg[channel] || written_reg[channel]);
      end

      // loop status only from an update since the last restart
      for (channel = 0; channel < NCH; channel = channel + 1) begin
        assert (dut.gen_seen_reg[channel*GEN_W+:GEN_W] == gen_prev_reg[channel]);
        assert (!dut.valid_reg[channel] || updated_reg[channel]
            || gen_reg[channel] != gen_prev_reg[channel]);
        assert (!dut.valid_reg[channel] || dut.gen_mem[channel] == gen_prev_reg[channel]);
        assert (updated_reg[channel] || (!ch_lock[channel] && !ch_fll[channel]
            && !ch_bitsync[channel] && ch_cn0[channel*`MW_CN0_W+:`MW_CN0_W] == 0));
      end
      assert (!(in_service && stale_reg) || dut.stale_reg
          || gen_reg[dut.channel_reg[1:0]] != gen_prev_reg[dut.channel_reg[1:0]]);
      assert (!(in_service && !stale_reg) || (!dut.stale_reg
          && gen_prev_reg[dut.channel_reg[1:0]] == dut.gen_reg));

      // service invariants
      assert (dut.service_reg <= SV_RECORD);
      assert (dut.next_reg < NCH);
      assert ((dut.service_reg == SV_IDLE) || dut.channel_reg < NCH);
      assert ((dut.service_reg != SV_CAPTURE) || sel_prev_reg == dut.channel_reg);
      assert (!in_service || (open_reg && open_ch_reg == dut.channel_reg
          && open_gen_reg == dut.gen_reg));
      assert (!holds_dump || dut.init_carr_reg == served_tag);
      assert ((dut.u_seq.step_reg == 7'd0 && !dut.u_seq.done_reg) || dut.service_reg == SV_RUN);
      assert (!dut.start_reg || (dut.service_reg == SV_RUN && dut.u_seq.step_reg == 7'd0));
      assert (!(dut.service_reg == SV_RUN && !dut.start_reg && dut.u_seq.step_reg == 7'd0)
          || dut.u_seq.done_reg);
      assert (!after_run || dut.u_seq.init_carr_reg == served_tag);

      // the state read back carries the served channel's tag
      assert ((dut.service_reg == SV_IDLE) || (dut.service_reg == SV_SELECT)
          || dut.base_reg == served_base[5:0]);
      assert (!(in_service && !dut.seed_reg) || (written_reg[dut.channel_reg[1:0]]
          && dut.channel_reg < NCH));
      assert (!(dut.service_reg == SV_READ && dut.word_reg == 5'd1 && !dut.seed_reg)
          || dut.u_state_ram.rd_data == served_tag);
      assert (!((dut.service_reg == SV_READ && dut.word_reg >= 5'd2 || dut.service_reg == SV_RUN)
          && !dut.seed_reg) || dut.state_buf_reg[STATE_WORDS*32-1-:32] == served_tag);
      assert (!(dut.service_reg == SV_WRITE && dut.word_reg >= STATE_WORDS));
      assert (!(dut.service_reg == SV_READ && dut.word_reg > STATE_WORDS));
    end
  end

endmodule
