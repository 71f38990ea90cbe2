`include "mw_defs.vh"

module mw_time_solution (
    input wire clk,
    input wire rst_n,

    input wire                  edge_stb,
    input wire                  tstep_stb,
    input wire [`MW_STEP_W-1:0] tstep_ticks,

    input  wire                      latch_done,
    input  wire [    `MW_TICK_W-1:0] meas_tick,
    output wire [      `MW_CH_W-1:0] m_meas_sel,
    input  wire                      m_meas_valid,
    input  wire [     `MW_GEN_W-1:0] m_meas_gen,
    input  wire [    `MW_CHIP_W-1:0] m_meas_chip,
    input  wire [     `MW_NCO_W-1:0] m_meas_frac,
    input  wire [    `MW_TICK_W-1:0] m_meas_tx_tick,
    input  wire [`MW_CARR_CYC_W-1:0] m_meas_carr_cyc,
    input  wire [     `MW_NCO_W-1:0] m_meas_carr_phase,
    input  wire                      m_meas_txc,

    input wire [             `MW_NCH-1:0] ch_enable,
    input wire [             `MW_NCH-1:0] ch_lock,
    input wire [   `MW_NCH*`MW_GEN_W-1:0] ch_gen,
    input wire [`MW_NCH*`MW_WEIGHT_W-1:0] ch_weight,

    input wire                    shd_single,
    input wire [    `MW_CH_W-1:0] shd_single_ch,
    input wire [`MW_THRESH_W-1:0] cfg_median_thresh,
    input wire [`MW_THRESH_W-1:0] cfg_slew_limit,
    input wire                    holdover,

    input  wire                        s_pred_wr,
    input  wire [        `MW_CH_W-1:0] s_pred_ch,
    input  wire [`MW_PRED_FIELD_W-1:0] s_pred_field,
    input  wire [                31:0] s_pred_wdata,
    input  wire                        s_pred_commit,
    input  wire [        `MW_CH_W-1:0] s_pred_commit_ch,
    input  wire [        `MW_CH_W-1:0] s_pred_rd_ch,
    input  wire [`MW_PRED_FIELD_W-1:0] s_pred_rd_field,
    output wire [                31:0] s_pred_rdata,
    output wire [         `MW_NCH-1:0] pred_committed,

    output wire                  sol_done,
    output wire                  sol_valid,
    output wire [`MW_BIAS_W-1:0] sol_bias,
    output wire [`MW_BIAS_W-1:0] sol_raw_bias,
    output wire [`MW_BIAS_W-1:0] sol_toffs,
    output wire [   `MW_NCH-1:0] sol_used,
    output wire [  `MW_CH_W-1:0] sol_count,
    output wire [`MW_TICK_W-1:0] sol_tick,

    input  wire [  `MW_CH_W-1:0] res_rd_ch,
    output wire [`MW_BIAS_W-1:0] res_rd_data,
    output wire [           2:0] res_rd_status
);

  localparam W = 96;
  localparam NCH = `MW_NCH;
  localparam [`MW_CH_W-1:0] LAST_CH = NCH - 1;

  localparam OP_ADD = 2'd0;

  // arithmetic request kinds
  localparam KIND_ALU = 2'd0;
  localparam KIND_RESID = 2'd1;

  // sequencer steps
  localparam PC_IDLE = 6'd0;
  localparam PC_RD_SEL = 6'd1;
  localparam PC_RD_LATCH = 6'd2;
  localparam PC_RS = 6'd3;
  localparam PC_RS_NEXT = 6'd16;
  localparam PC_MED = 6'd17;
  localparam PC_USED = 6'd24;
  localparam PC_RAW = 6'd25;
  localparam PC_CONT = 6'd26;
  localparam PC_MC_CUR = 6'd27;
  localparam PC_MC_PREV = 6'd28;
  localparam PC_OFFS = 6'd29;
  localparam PC_FINAL = 6'd37;
  localparam PC_WM = 6'd40;

  // per-channel results of the epoch
  reg  [          NCH-1:0] meas_reg;
  reg  [          NCH-1:0] elig_reg;
  reg  [          NCH-1:0] rej_reg;
  reg  [          NCH-1:0] used_reg;

  reg                      reweight_reg;

  // sequencer and work registers
  reg  [              5:0] pc_reg;
  reg  [              5:0] ret_reg;
  reg                      issued_reg;
  reg  [     `MW_CH_W-1:0] ch_reg;
  reg  [   `MW_TICK_W-1:0] ts_reg;
  reg  [   `MW_TICK_W-1:0] tpred_reg;
  reg  [   `MW_CHIP_W-1:0] chip_reg;
  reg  [    `MW_NCO_W-1:0] frac_reg;
  reg  [   `MW_TICK_W-1:0] tx_reg;
  reg  [            W-1:0] tmp_reg;
  reg  [          NCH-1:0] wm_mask_reg;
  reg                      wm_prev_reg;
  reg  [   `MW_BIAS_W-1:0] raw_reg;
  reg  [   `MW_BIAS_W-1:0] mean_cur_reg;
  reg  [   `MW_BIAS_W-1:0] mean_prev_reg;
  reg  [   `MW_BIAS_W-1:0] praw_reg;
  reg  [          NCH-1:0] common_reg;

  // prediction sets
  wire                     sel_valid;
  wire [    `MW_GEN_W-1:0] sel_gen;
  wire [`MW_PRED_C0_W-1:0] sel_c0;
  wire [`MW_PRED_C1_W-1:0] sel_c1;
  wire [`MW_PRED_C2_W-1:0] sel_c2;
  wire [   `MW_TICK_W-1:0] sel_tref;
  wire                     start = latch_done && (pc_reg == PC_IDLE);

  // kept from the last valid epoch, mode copies, holdover mark and results
  wire [    `MW_GEN_W-1:0] cur_gen;
  wire [ `MW_WEIGHT_W-1:0] cur_weight;
  wire                     cur_enable;
  wire                     cur_lock;
  wire                     solve_single_reg;
  wire [     `MW_CH_W-1:0] solve_single_ch_reg;
  wire                     mark_used_reg;
  wire [          NCH-1:0] gen_wrap;
  wire [          NCH-1:0] stale;
  wire [          NCH-1:0] prev_used_reg;
  wire [   `MW_BIAS_W-1:0] prev_raw_reg;
  wire                     any_valid_reg;
  wire [   `MW_BIAS_W-1:0] toffs_reg;
  wire                     final_now;
  wire [   `MW_STEP_W-1:0] raw_fix;
  wire [   `MW_STEP_W-1:0] bias_fix;
  wire [   `MW_BIAS_W-1:0] toffs_new;
  wire [   `MW_BIAS_W-1:0] bias_new;

  mw_sol_keep u_keep (
      .clk            (clk),
      .rst_n          (rst_n),
      .edge_stb       (edge_stb),
      .shd_single     (shd_single),
      .shd_single_ch  (shd_single_ch),
      .holdover       (holdover),
      .ch_gen         (ch_gen),
      .ch_weight      (ch_weight),
      .ch_enable      (ch_enable),
      .ch_lock        (ch_lock),
      .ch             (ch_reg),
      .cur_gen        (cur_gen),
      .cur_weight     (cur_weight),
      .cur_enable     (cur_enable),
      .cur_lock       (cur_lock),
      .start          (start),
      .txc_seen       ((pc_reg == PC_RD_LATCH) && m_meas_txc),
      .solve_single   (solve_single_reg),
      .solve_single_ch(solve_single_ch_reg),
      .mark_used      (mark_used_reg),
      .gen_wrap       (gen_wrap),
      .stale          (stale),
      .prev_used      (prev_used_reg),
      .prev_raw       (prev_raw_reg),
      .any_valid      (any_valid_reg),
      .finish         (final_now),
      .used           (used_reg),
      .tick           (ts_reg),
      .raw            (raw_reg),
      .raw_out        ({raw_fix, raw_reg[31:0]}),
      .bias_out       ({bias_fix, bias_new[31:0]}),
      .toffs_new      (toffs_new),
      .sol_done       (sol_done),
      .sol_valid      (sol_valid),
      .sol_bias       (sol_bias),
      .sol_raw_bias   (sol_raw_bias),
      .sol_toffs      (toffs_reg),
      .sol_used       (sol_used),
      .sol_count      (sol_count),
      .sol_tick       (sol_tick)
  );

  mw_sol_pred u_pred (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_pred_wr       (s_pred_wr),
      .s_pred_ch       (s_pred_ch),
      .s_pred_field    (s_pred_field),
      .s_pred_wdata    (s_pred_wdata),
      .s_pred_commit   (s_pred_commit),
      .s_pred_commit_ch(s_pred_commit_ch),
      .s_pred_rd_ch    (s_pred_rd_ch),
      .s_pred_rd_field (s_pred_rd_field),
      .s_pred_rdata    (s_pred_rdata),
      .pred_committed  (pred_committed),
      .apply           (start),
      .ch_gen          (ch_gen),
      .gen_wrap        (gen_wrap),
      .sel_ch          (ch_reg),
      .sel_valid       (sel_valid),
      .sel_gen         (sel_gen),
      .sel_c0          (sel_c0),
      .sel_c1          (sel_c1),
      .sel_c2          (sel_c2),
      .sel_tref        (sel_tref)
  );

  // median test, lent the arithmetic unit and the channel store while it runs
  wire med_run = (pc_reg == PC_MED);
  wire med_done;
  wire [`MW_CH_W-1:0] med_ch;
  wire med_start;
  wire [1:0] med_op;
  wire [W-1:0] med_a;
  wire [W-1:0] med_b;
  wire [6:0] med_shift;
  wire [NCH-1:0] med_rej;

  // weighted mean, lent them in the same way
  wire wm_run = (pc_reg == PC_WM);
  wire wm_done;
  wire [`MW_CH_W-1:0] wm_ch;
  wire [`MW_STEP_W-1:0] wm_val_hi;
  wire wm_start;
  wire [1:0] wm_kind;
  wire [W-1:0] wm_a;
  wire [W-1:0] wm_b;
  wire [W-1:0] wm_value;

  // step, offset and output bias, lent them in the same way
  wire offs_run = (pc_reg == PC_OFFS);
  wire offs_first = !any_valid_reg;
  wire offs_same = !mark_used_reg && !reweight_reg && (common_reg == used_reg) &&
      (common_reg == prev_used_reg);
  wire offs_empty = (common_reg == {NCH{1'b0}});
  wire offs_done;
  wire offs_start;
  wire [1:0] offs_op;
  wire [W-1:0] offs_a;
  wire [W-1:0] offs_b;

  // shared arithmetic; the sequencer itself asks only for residuals
  wire math_start = (pc_reg == PC_RS) && !issued_reg;
  wire [1:0] math_kind = (pc_reg == PC_RS) ? KIND_RESID : KIND_ALU;
  wire math_done;
  wire [W-1:0] math_result;

  mw_sol_math u_math (
      .clk   (clk),
      .rst_n (rst_n),
      .start (med_run ? med_start : wm_run ? wm_start : offs_run ? offs_start : math_start),
      .kind  (med_run ? KIND_ALU : wm_run ? wm_kind : math_kind),
      .op    (med_run ? med_op : wm_run ? OP_ADD : offs_run ? offs_op : OP_ADD),
      .a     (med_run ? med_a : wm_run ? wm_a : offs_run ? offs_a : tmp_reg),
      .b     (med_run ? med_b : wm_run ? wm_b : offs_run ? offs_b : {W{1'b0}}),
      .shift (med_run ? med_shift : 7'd0),
      .done  (math_done),
      .result(math_result),
      .ts    (ts_reg[31:0]),
      .tp    (tpred_reg),
      .chip  (chip_reg),
      .frac  (frac_reg),
      .tx    (tx_reg[31:0]),
      .c0    (sel_c0),
      .c1    (sel_c1),
      .c2    (sel_c2),
      .tref  (sel_tref)
  );

  // measurement flags of the channel being read
  wire cur_measured = cur_enable && cur_lock && m_meas_valid &&
      (m_meas_gen == cur_gen) && sel_valid && (sel_gen == m_meas_gen);
  wire cur_eligible = cur_measured && (cur_weight != {`MW_WEIGHT_W{1'b0}}) &&
      (!solve_single_reg || (solve_single_ch_reg == ch_reg));

  // steps are registered first and summed over the epoch solved
  wire step_d1;
  wire [`MW_STEP_W-1:0] win;
  wire fix_ok;
  wire [`MW_STEP_W-1:0] praw_hi;
  wire [`MW_STEP_W-1:0] val_fix;
  assign final_now = (pc_reg == PC_FINAL) && fix_ok && !tstep_stb && !step_d1;

  mw_sol_step u_step (
      .clk         (clk),
      .rst_n       (rst_n),
      .tstep_stb   (tstep_stb),
      .tstep_ticks (tstep_ticks),
      .start       (start),
      .solving     (pc_reg != PC_IDLE),
      .final_step  (pc_reg == PC_FINAL),
      .keep        (final_now && (used_reg != {NCH{1'b0}})),
      .raw_hi      (raw_reg[63:32]),
      .bias_hi     (bias_new[63:32]),
      .prev_raw_hi (prev_raw_reg[63:32]),
      .val_hi      (wm_val_hi),
      .step_pending(step_d1),
      .win         (win),
      .fix_ok      (fix_ok),
      .raw_fix     (raw_fix),
      .bias_fix    (bias_fix),
      .praw_hi     (praw_hi),
      .val_fix     (val_fix)
  );

  // per-channel results
  wire [`MW_BIAS_W-1:0] res_this;
  wire [`MW_BIAS_W-1:0] prev_this;
  wire [`MW_WEIGHT_W-1:0] weight_this;
  wire [NCH-1:0] below_now;
  wire [NCH-1:0] common_now;
  wire [NCH-1:0] weight_moved;

  mw_sol_store u_store (
      .clk        (clk),
      .rst_n      (rst_n),
      .ch         (med_run ? med_ch : wm_run ? wm_ch : ch_reg),
      .res_this   (res_this),
      .prev_this  (prev_this),
      .weight_this(weight_this),
      .meas_write (pc_reg == PC_RD_LATCH),
      .measured   (cur_measured),
      .gen_in     (m_meas_gen),
      .weight_in  (cur_weight),
      .res_write  ((pc_reg == PC_RS) && math_done),
      .res_in     (math_result[63:0]),
      .fix        (final_now),
      .keep       (final_now && (used_reg != {NCH{1'b0}})),
      .win        (win),
      .meas       (meas_reg),
      .elig       (elig_reg),
      .used       (used_reg),
      .prev_used  (prev_used_reg),
      .below      (below_now),
      .common     (common_now),
      .moved      (weight_moved),
      .rd_ch      (res_rd_ch),
      .rd_data    (res_rd_data)
  );

  mw_sol_median u_median (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (med_run),
      .done       (med_done),
      .elig       (elig_reg),
      .thresh     (cfg_median_thresh),
      .ch         (med_ch),
      .res_this   (res_this),
      .below      (below_now),
      .math_start (med_start),
      .math_op    (med_op),
      .math_a     (med_a),
      .math_b     (med_b),
      .math_shift (med_shift),
      .math_done  (math_done),
      .math_result(math_result),
      .rej        (med_rej)
  );

  mw_sol_wmean u_wmean (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (wm_run),
      .done       (wm_done),
      .mask       (wm_mask_reg),
      .prev       (wm_prev_reg),
      .ch         (wm_ch),
      .res_this   (res_this),
      .prev_this  (prev_this),
      .weight_this(weight_this),
      .val_hi     (wm_val_hi),
      .val_fix    (val_fix),
      .math_start (wm_start),
      .math_kind  (wm_kind),
      .math_a     (wm_a),
      .math_b     (wm_b),
      .math_done  (math_done),
      .math_result(math_result),
      .value      (wm_value)
  );

  mw_sol_offset u_offset (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (offs_run),
      .done       (offs_done),
      .first      (offs_first),
      .same       (offs_same),
      .empty      (offs_empty),
      .raw        (raw_reg),
      .praw       (praw_reg),
      .mean_cur   (mean_cur_reg),
      .mean_prev  (mean_prev_reg),
      .toffs      (toffs_reg),
      .slew_limit (cfg_slew_limit),
      .math_start (offs_start),
      .math_op    (offs_op),
      .math_a     (offs_a),
      .math_b     (offs_b),
      .math_done  (math_done),
      .math_result(math_result),
      .toffs_new  (toffs_new),
      .bias_new   (bias_new)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      meas_reg      <= {NCH{1'b0}};
      elig_reg      <= {NCH{1'b0}};
      rej_reg       <= {NCH{1'b0}};
      used_reg      <= {NCH{1'b0}};
      reweight_reg  <= 1'b0;
      pc_reg        <= PC_IDLE;
      ret_reg       <= PC_IDLE;
      issued_reg    <= 1'b0;
      ch_reg        <= {`MW_CH_W{1'b0}};
      ts_reg        <= {`MW_TICK_W{1'b0}};
      tpred_reg     <= {`MW_TICK_W{1'b0}};
      chip_reg      <= {`MW_CHIP_W{1'b0}};
      frac_reg      <= {`MW_NCO_W{1'b0}};
      tx_reg        <= {`MW_TICK_W{1'b0}};
      tmp_reg       <= {W{1'b0}};
      wm_mask_reg   <= {NCH{1'b0}};
      wm_prev_reg   <= 1'b0;
      raw_reg       <= {`MW_BIAS_W{1'b0}};
      mean_cur_reg  <= {`MW_BIAS_W{1'b0}};
      mean_prev_reg <= {`MW_BIAS_W{1'b0}};
      praw_reg      <= {`MW_BIAS_W{1'b0}};
      common_reg    <= {NCH{1'b0}};
    end else begin
      if (math_done && !med_run && !wm_run && !offs_run) begin
        issued_reg <= 1'b0;
      end else if (math_start) begin
        issued_reg <= 1'b1;
      end

      case (pc_reg)
        PC_IDLE: begin
          if (latch_done) begin
            ts_reg   <= meas_tick;
            ch_reg   <= {`MW_CH_W{1'b0}};
            meas_reg <= {NCH{1'b0}};
            elig_reg <= {NCH{1'b0}};
            rej_reg  <= {NCH{1'b0}};
            pc_reg   <= PC_RD_SEL;
          end
        end

        // measurement read, one channel at a time
        // prediction tick: T_s less the kept raw bias, rounded half up
        PC_RD_SEL: begin
          tpred_reg <= ts_reg - {{(`MW_TICK_W - `MW_STEP_W) {praw_hi[`MW_STEP_W-1]}}, praw_hi} -
              {{(`MW_TICK_W - 1) {1'b0}}, prev_raw_reg[31]};
          pc_reg <= PC_RD_LATCH;
        end

        PC_RD_LATCH: begin
          chip_reg         <= m_meas_chip;
          frac_reg         <= m_meas_frac;
          tx_reg           <= m_meas_tx_tick;
          meas_reg[ch_reg] <= cur_measured;
          elig_reg[ch_reg] <= cur_eligible;
          if (cur_measured) begin
            pc_reg <= PC_RS;
          end else begin
            pc_reg <= PC_RS_NEXT;
          end
        end

        PC_RS: begin
          if (math_done) begin
            pc_reg <= PC_RS_NEXT;
          end
        end

        PC_RS_NEXT: begin
          if (ch_reg == LAST_CH) begin
            pc_reg <= PC_MED;
          end else begin
            ch_reg <= ch_reg + 1'b1;
            pc_reg <= PC_RD_SEL;
          end
        end

        // median test
        PC_MED: begin
          if (med_done) begin
            rej_reg <= med_rej;
            pc_reg  <= PC_USED;
          end
        end

        // weighted bias
        PC_USED: begin
          used_reg <= elig_reg & ~rej_reg;
          if ((elig_reg & ~rej_reg) == {NCH{1'b0}}) begin
            pc_reg <= PC_FINAL;
          end else begin
            wm_mask_reg <= elig_reg & ~rej_reg;
            wm_prev_reg <= 1'b0;
            ret_reg     <= PC_RAW;
            pc_reg      <= PC_WM;
          end
        end

        PC_RAW: begin
          raw_reg  <= tmp_reg[63:0];
          praw_reg <= {praw_hi, prev_raw_reg[31:0]};
          // a corrected transmit-epoch tick or a wrapped generation counts as newly added, a new
          // weight as a set change
          if (mark_used_reg) begin
            common_reg <= {NCH{1'b0}};
          end else begin
            common_reg <= common_now & ~stale;
          end
          reweight_reg <= |(common_now & ~stale & weight_moved);
          pc_reg <= PC_CONT;
        end

        // continuity
        PC_CONT: begin
          if (offs_first || offs_same || offs_empty) begin
            pc_reg <= PC_OFFS;
          end else begin
            wm_mask_reg <= common_reg;
            wm_prev_reg <= 1'b0;
            ret_reg     <= PC_MC_CUR;
            pc_reg      <= PC_WM;
          end
        end

        PC_MC_CUR: begin
          mean_cur_reg <= tmp_reg[63:0];
          wm_mask_reg  <= common_reg;
          wm_prev_reg  <= 1'b1;
          ret_reg      <= PC_MC_PREV;
          pc_reg       <= PC_WM;
        end

        PC_MC_PREV: begin
          mean_prev_reg <= tmp_reg[63:0];
          pc_reg        <= PC_OFFS;
        end

        // step, transition offset and output bias
        PC_OFFS: begin
          if (offs_done) begin
            pc_reg <= PC_FINAL;
          end
        end

        // results and kept values, in a clock without a step in it or pending
        PC_FINAL: begin
          if (final_now) begin
            pc_reg <= PC_IDLE;
          end
        end

        // weighted mean over wm_mask into tmp
        PC_WM: begin
          if (wm_done) begin
            tmp_reg <= wm_value;
            pc_reg  <= ret_reg;
          end
        end

        default: begin
          pc_reg <= PC_IDLE;
        end
      endcase
    end
  end

  // the solution uses the code phase only, and a pseudorange needs the low tick bits alone
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_meas = ^{m_meas_carr_cyc, m_meas_carr_phase, tx_reg[47:32]};
  /* verilator lint_on UNUSEDSIGNAL */

  assign m_meas_sel = ch_reg;
  assign sol_toffs = toffs_reg;

  assign res_rd_status = (res_rd_ch < NCH) ? {rej_reg[res_rd_ch], meas_reg[res_rd_ch],
      used_reg[res_rd_ch]} : 3'd0;

endmodule
