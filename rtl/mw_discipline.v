`include "mw_defs.vh"

module mw_discipline (
    input wire clk,
    input wire rst_n,

    input wire                       edge_stb,
    input wire                       tstep_stb,
    input wire [     `MW_STEP_W-1:0] tstep_ticks,
    input wire [`MW_PERIOD_MS_W-1:0] act_period_ms,

    input wire                  sol_done,
    input wire                  sol_valid,
    input wire [`MW_BIAS_W-1:0] sol_bias,

    input  wire [`MW_STEER_W-1:0] shd_steer,
    input  wire [ `MW_GAIN_W-1:0] shd_kp,
    input  wire [ `MW_GAIN_W-1:0] shd_ki,
    input  wire [`MW_SHIFT_W-1:0] shd_avg_shift,
    input  wire [`MW_SHIFT_W-1:0] shd_rate_shift,
    input  wire [`MW_SHIFT_W-1:0] shd_drift_shift,
    input  wire [ `MW_BIAS_W-1:0] shd_preset,
    input  wire                   shd_preset_arm,
    output wire                   preset_evt,

    input wire [   `MW_DAC_W-1:0] cfg_dac_center,
    input wire [   `MW_DAC_W-1:0] cfg_dac_min,
    input wire [   `MW_DAC_W-1:0] cfg_dac_max,
    input wire [  `MW_GAIN_W-1:0] cfg_aid_gain,
    input wire [   `MW_DAC_W-1:0] cfg_aid_ref,
    input wire [`MW_HOLD_N_W-1:0] cfg_hold_n,

    output wire                 m_dac_valid,
    output wire [`MW_DAC_W-1:0] m_dac_word,

    input wire                 spi_frame_start,
    input wire [`MW_DAC_W-1:0] spi_frame_word,
    input wire                 spi_frame_done,

    output wire                     aid_valid,
    output wire [    `MW_NCO_W-1:0] carr_aid,
    output wire [    `MW_NCO_W-1:0] code_aid,
    output wire [`MW_AID_REM_W-1:0] code_aid_rem,

    output wire                  disc_done,
    output wire [`MW_BIAS_W-1:0] disc_bias,
    output wire [`MW_RATE_W-1:0] disc_rate,
    output wire                  holdover,

    output wire [`MW_BIAS_W-1:0] stat_integ,
    output wire [`MW_RATE_W-1:0] stat_drift,
    output wire [`MW_BIAS_W-1:0] stat_bavg,
    output wire [ `MW_DAC_W-1:0] stat_dac_word,
    output wire                  sat_hi,
    output wire                  sat_lo,
    output wire                  sat_evt,
    output wire                  holdover_evt
);

  localparam W = 96;
  localparam LIM_W = `MW_DAC_W + 1;
  localparam WORD_W = 34;
  localparam MANT_W = 27;

  localparam [W-1:0] RATE_IN_MAX = {{(W - 47) {1'b0}}, {47{1'b1}}};
  localparam [W-1:0] BSS_MAX = {{(W - 47) {1'b0}}, {47{1'b1}}};

  localparam OP_ADD = 2'd0;
  localparam OP_SUB = 2'd1;
  localparam OP_MUL = 2'd2;
  localparam OP_RND = 2'd3;

  // sequencer steps
  localparam PC_IDLE = 6'd0;
  localparam PC_DECIDE = 6'd1;
  localparam PC_TRANS = 6'd2;
  localparam PC_BSS_ABS = 6'd3;
  localparam PC_BSS_DIV = 6'd4;
  localparam PC_BSS_RND = 6'd5;
  localparam PC_BSS_SAT = 6'd6;
  localparam PC_BSS_NEG = 6'd7;
  localparam PC_TR_GOLD = 6'd8;
  localparam PC_TR_GNEW = 6'd9;
  localparam PC_TR_SUB = 6'd10;
  localparam PC_TR_ADD = 6'd11;
  localparam PC_TR_BOUND = 6'd12;
  localparam PC_PRESET = 6'd13;
  localparam PC_MEAS = 6'd14;
  localparam PC_RT_SUB = 6'd15;
  localparam PC_RT_FILT = 6'd16;
  localparam PC_RT_WRITE = 6'd17;
  localparam PC_AVG = 6'd18;
  localparam PC_AVG_WRITE = 6'd19;
  localparam PC_LOOP = 6'd20;
  localparam PC_LP_PTERM = 6'd21;
  localparam PC_LP_HOLD = 6'd22;
  localparam PC_LP_ADD = 6'd23;
  localparam PC_LP_BOUND = 6'd24;
  localparam PC_LP_U = 6'd25;
  localparam PC_LP_RND = 6'd26;
  localparam PC_LP_WORD = 6'd27;
  localparam PC_LP_CHECK = 6'd28;
  localparam PC_LP_DRIFT = 6'd29;
  localparam PC_DR_FILT = 6'd30;
  localparam PC_DR_WRITE = 6'd31;
  localparam PC_LP_COMMIT = 6'd32;
  localparam PC_CLAMP = 6'd33;
  localparam PC_BOOK = 6'd34;
  localparam PC_LP_KEEP = 6'd35;
  localparam PC_IREF = 6'd36;
  localparam PC_IR_RND = 6'd37;
  localparam PC_IR_ADD = 6'd38;
  localparam PC_IR_BOUND = 6'd39;
  localparam PC_GM_LO = 6'd40;
  localparam PC_GM_HI = 6'd41;
  localparam PC_GM_ADD = 6'd42;
  localparam PC_GM_RND = 6'd43;
  localparam PC_DP_LO = 6'd44;
  localparam PC_DP_HI = 6'd45;
  localparam PC_DP_ADD = 6'd46;
  localparam PC_LP_WORD_HI = 6'd47;
  localparam PC_RA_ABS = 6'd48;
  localparam PC_RA_DIV = 6'd49;
  localparam PC_RA_INC = 6'd50;
  localparam PC_RA_NEG = 6'd51;
  localparam PC_FI_SUB = 6'd52;
  localparam PC_FI_RND = 6'd53;
  localparam PC_FI_ADD = 6'd54;

  // filter operands
  localparam FILT_RATE = 2'd0;
  localparam FILT_AVG = 2'd1;
  localparam FILT_DRIFT = 2'd2;

  // active and waiting copies of the shadow registers
  reg  [    `MW_STEER_W-1:0] steer_reg;
  reg  [     `MW_GAIN_W-1:0] kp_reg;
  reg  [     `MW_GAIN_W-1:0] ki_reg;
  reg  [    `MW_SHIFT_W-1:0] avg_shift_reg;
  reg  [    `MW_SHIFT_W-1:0] rate_shift_reg;
  reg  [    `MW_SHIFT_W-1:0] drift_shift_reg;
  reg                        preset_arm_reg;
  reg  [     `MW_BIAS_W-1:0] preset_reg;
  reg                        wait_valid_reg;
  reg  [    `MW_STEER_W-1:0] wait_steer_reg;
  reg  [     `MW_GAIN_W-1:0] wait_kp_reg;
  reg  [     `MW_GAIN_W-1:0] wait_ki_reg;
  reg  [    `MW_SHIFT_W-1:0] wait_avg_shift_reg;
  reg  [    `MW_SHIFT_W-1:0] wait_rate_shift_reg;
  reg  [    `MW_SHIFT_W-1:0] wait_drift_shift_reg;
  reg                        wait_preset_arm_reg;
  reg  [     `MW_BIAS_W-1:0] wait_preset_reg;

  // loop state
  reg  [     `MW_BIAS_W-1:0] integ_reg;
  reg  [     `MW_BIAS_W-1:0] integ_new_reg;
  reg  [     `MW_RATE_W-1:0] drift_reg;
  reg  [     `MW_RATE_W-1:0] rate_reg;
  reg  [     `MW_BIAS_W-1:0] bavg_reg;
  reg  [     `MW_BIAS_W-1:0] blast_reg;
  reg  [     `MW_BIAS_W-1:0] bin_reg;
  reg  [     `MW_BIAS_W-1:0] x_reg;
  reg  [     `MW_BIAS_W-1:0] inc_reg;
  reg  [     `MW_BIAS_W-1:0] pterm_reg;
  reg  [     `MW_BIAS_W-1:0] u_reg;
  reg  [     `MW_BIAS_W-1:0] gm_keep_reg;
  reg  [              W-1:0] tmp_reg;
  reg  [     `MW_BIAS_W-1:0] hi_part_reg;
  reg  [         WORD_W-1:0] word_reg;
  reg  [      `MW_DAC_W-1:0] dac_word_reg;

  // control
  reg  [                5:0] pc_reg;
  reg                        early_reg;
  reg                        word_carry_reg;
  reg  [                5:0] ret_reg;
  reg                        issued_reg;
  reg  [     `MW_GAIN_W-1:0] gm_gain_reg;
  reg  [     `MW_BIAS_W-1:0] gm_x_reg;
  reg  [                1:0] filt_sel_reg;
  reg                        neg_reg;
  reg                        refused_reg;
  reg                        valid_reg;
  reg  [`MW_PERIOD_MS_W-1:0] period_reg;
  reg  [`MW_PERIOD_MS_W-1:0] period_prev_reg;
  reg                        valid_prev_reg;
  reg                        hold_reg;
  reg                        hold_new_reg;
  reg                        measure_reg;
  reg                        auto_reg;
  reg  [   `MW_HOLD_N_W-1:0] miss_reg;
  reg  [     `MW_GAIN_W-1:0] kpeff_reg;
  reg  [     `MW_GAIN_W-1:0] kpeff_new_reg;
  reg  [         MANT_W-1:0] ki_mag_reg;
  reg                        avg_init_reg;
  reg                        word_run_reg;
  reg  [     `MW_STEP_W-1:0] step_acc_reg;
  reg                        step_d1_reg;
  reg  [               31:0] quiet_reg;
  reg  [     `MW_BIAS_W-1:0] iref_reg;
  reg                        entry_reg;
  reg  [     `MW_STEP_W-1:0] step_d1_ticks_reg;
  reg  [      `MW_DAC_W-1:0] center_reg;
  reg  [      `MW_DAC_W-1:0] min_reg;
  reg  [      `MW_DAC_W-1:0] max_reg;
  reg                        done_reg;
  reg                        dac_valid_reg;
  reg                        sat_hi_reg;
  reg                        sat_lo_reg;
  reg                        sat_evt_reg;
  reg                        clamp_reg;
  reg                        hold_evt_reg;
  reg                        auto_evt_reg;
  reg  [          LIM_W-1:0] lim_hi_reg;
  reg  [          LIM_W-1:0] lim_lo_reg;

  // shared arithmetic
  reg                        alu_start;
  reg  [                1:0] alu_op;
  reg  [              W-1:0] alu_a;
  reg  [              W-1:0] alu_b;
  reg  [                6:0] alu_shift;
  wire                       alu_done;
  wire [              W-1:0] alu_result;

  reg                        div_start;
  reg  [              W-1:0] div_numer;
  reg  [               31:0] div_denom;
  // the divider is only started from an idle step, so its busy flag is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire                       div_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                       div_done;
  wire [              W-1:0] div_quot;
  wire [               31:0] div_rem;

  mw_sol_alu u_alu (
      .clk   (clk),
      .rst_n (rst_n),
      .start (alu_start),
      .op    (alu_op),
      .a     (alu_a),
      .b     (alu_b),
      .shift (alu_shift),
      .done  (alu_done),
      .result(alu_result)
  );

  mw_div_iter #(
      .NUM_W(W),
      .DEN_W(32)
  ) u_div (
      .clk  (clk),
      .rst_n(rst_n),
      .start(div_start),
      .numer(div_numer),
      .denom(div_denom),
      .busy (div_busy),
      .done (div_done),
      .quot (div_quot),
      .rem  (div_rem)
  );

  // aid words
  wire [`MW_DAC_W-1:0] sent_word;

  mw_disc_aid u_aid (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_aid_gain   (cfg_aid_gain),
      .cfg_aid_ref    (cfg_aid_ref),
      .spi_frame_start(spi_frame_start),
      .spi_frame_word (spi_frame_word),
      .spi_frame_done (spi_frame_done),
      .aid_valid      (aid_valid),
      .carr_aid       (carr_aid),
      .code_aid       (code_aid),
      .code_aid_rem   (code_aid_rem),
      .sent_word      (sent_word)
  );

  // sign extension and gain fields
  function [W-1:0] sext;
    input [`MW_BIAS_W-1:0] value;
    begin
      sext = {{(W - `MW_BIAS_W) {value[`MW_BIAS_W-1]}}, value};
    end
  endfunction

  function [32:0] gain_mant;
    input [`MW_GAIN_W-1:0] gain;
    begin
      gain_mant = {{(33 - MANT_W) {gain[MANT_W-1]}}, gain[MANT_W-1:0]};
    end
  endfunction

  // saturation to 64 bits
  function [`MW_BIAS_W-1:0] sat64;
    input [W-1:0] value;
    begin
      if (value[W-1:63] == {(W - 63) {value[W-1]}}) sat64 = value[63:0];
      else if (value[W-1]) sat64 = {1'b1, 63'd0};
      else sat64 = {1'b0, {63{1'b1}}};
    end
  endfunction

  // integrator bound from the registered limits
  wire [W-1:0] bound_in = (pc_reg == PC_PRESET) ? sext(preset_reg) : tmp_reg;
  wire bound_fits = (bound_in[W-1:53] == {(W - 53) {bound_in[53]}});
  wire [21:0] bound_top = bound_in[53:32];
  wire [21:0] lim_hi_ext = {lim_hi_reg[LIM_W-1], lim_hi_reg};
  wire [21:0] lim_lo_ext = {lim_lo_reg[LIM_W-1], lim_lo_reg};
  wire bound_above = bound_fits ? (($signed(
      bound_top
  ) > $signed(
      lim_hi_ext
  )) || ((bound_top == lim_hi_ext) && (bound_in[31:0] != 32'd0))) : !bound_in[W-1];
  wire bound_below = bound_fits ? ($signed(bound_top) < $signed(lim_lo_ext)) : bound_in[W-1];
  wire [`MW_BIAS_W-1:0] bound_out = bound_above ? {{(32 - LIM_W) {lim_hi_reg[LIM_W-1]}}, lim_hi_reg, 32'd0} :
      bound_below ? {{(32 - LIM_W) {lim_lo_reg[LIM_W-1]}}, lim_lo_reg, 32'd0} : bound_in[63:0];

  // drift clamp
  wire drift_above = !tmp_reg[W-1] && (tmp_reg[W-1:52] != {(W - 52) {1'b0}});
  wire drift_below = tmp_reg[W-1] && !((tmp_reg[W-1:52] == {(W - 52) {1'b1}}) &&
      (tmp_reg[51:0] != 52'd0));
  wire [`MW_RATE_W-1:0] drift_clamped = drift_above ? {12'd0, {52{1'b1}}} :
      drift_below ? {{12{1'b1}}, 51'd0, 1'b1} : tmp_reg[63:0];

  // epoch decisions
  wire steering = (steer_reg == `MW_STEER_NORMAL);
  wire [`MW_HOLD_N_W-1:0] miss_next = (miss_reg == {`MW_HOLD_N_W{1'b1}}) ? miss_reg :
      miss_reg + 1'b1;
  wire auto_enter = steering && !valid_reg && (cfg_hold_n != {`MW_HOLD_N_W{1'b0}}) &&
      (miss_next >= cfg_hold_n) && !auto_reg;
  wire auto_next = steering && !valid_reg && (auto_reg || auto_enter);
  wire hold_next = (steer_reg == `MW_STEER_HOLDOVER) || auto_next;
  wire measure_next = steer_reg[1];
  wire same_period = valid_prev_reg && (period_reg == period_prev_reg);
  wire [MANT_W-1:0] ki_mant = ki_reg[MANT_W-1:0];

  // drift learning rests for 2^DRIFT_SHIFT steering epochs after a loop event
  wire [31:0] quiet_start = 32'd1 << drift_shift_reg;

  // magnitude limits, operands known to be non-negative
  wire rate_in_over = (tmp_reg[W-1:47] != {(W - 47) {1'b0}});
  wire bss_over = rate_in_over;

  // rounding of a quotient against the period
  wire [32:0] rem_twice = {div_rem, 1'b0};
  wire rate_round_up = (rem_twice >= {{(33 - `MW_PERIOD_MS_W) {1'b0}}, period_reg});

  // dac word against the limits
  wire [WORD_W-1:0] dac_max_ext = {{(WORD_W - `MW_DAC_W) {1'b0}}, max_reg};
  wire [WORD_W-1:0] dac_min_ext = {{(WORD_W - `MW_DAC_W) {1'b0}}, min_reg};
  wire word_above = $signed(word_reg) > $signed(dac_max_ext);
  wire word_below = $signed(word_reg) < $signed(dac_min_ext);
  wire inc_pos = !inc_reg[63] && (inc_reg != 64'd0);
  wire inc_neg = inc_reg[63];

  // filter operand
  reg [`MW_BIAS_W-1:0] filt_value;
  reg [`MW_SHIFT_W-1:0] filt_shift;
  always @* begin
    case (filt_sel_reg)
      FILT_AVG: begin
        filt_value = bavg_reg;
        filt_shift = avg_shift_reg;
      end
      FILT_DRIFT: begin
        filt_value = drift_reg;
        filt_shift = drift_shift_reg;
      end
      default: begin
        filt_value = rate_reg;
        filt_shift = rate_shift_reg;
      end
    endcase
  end

  // step of the current clock

  // arithmetic requests of each step
  always @* begin
    alu_start = 1'b0;
    alu_op    = OP_ADD;
    alu_a     = tmp_reg;
    alu_b     = {W{1'b0}};
    alu_shift = 7'd0;
    div_start = 1'b0;
    div_numer = tmp_reg;
    div_denom = {{(32 - `MW_PERIOD_MS_W) {1'b0}}, period_reg};
    case (pc_reg)
      PC_BSS_ABS, PC_BSS_NEG, PC_RA_ABS, PC_RA_NEG: begin
        alu_start = !issued_reg && (tmp_reg[W-1] || (pc_reg == PC_BSS_NEG) || (pc_reg == PC_RA_NEG));
        alu_op = OP_SUB;
        alu_a = {W{1'b0}};
        alu_b = tmp_reg;
      end
      PC_BSS_DIV: begin
        div_start = !issued_reg;
        div_numer = tmp_reg << ki_reg[31:27];
        div_denom = {{(32 - MANT_W) {1'b0}}, ki_mag_reg};
      end
      PC_BSS_RND: begin
        alu_start = !issued_reg;
        alu_op    = OP_RND;
        alu_a     = div_quot;
        alu_shift = 7'd8;
      end
      PC_TR_SUB: begin
        alu_start = !issued_reg;
        alu_op    = OP_SUB;
        alu_a     = sext(gm_keep_reg);
        alu_b     = sext(gm_x_reg);
      end
      PC_TR_ADD: begin
        alu_start = !issued_reg;
        alu_a     = entry_reg ? sext(iref_reg) : sext(integ_reg);
        alu_b     = tmp_reg;
      end
      PC_IR_RND: begin
        alu_start = !issued_reg;
        alu_op    = OP_RND;
        alu_shift = 7'd16;
      end
      PC_IR_ADD: begin
        alu_start = !issued_reg;
        alu_a     = sext(iref_reg);
        alu_b     = tmp_reg;
      end
      PC_RT_SUB: begin
        alu_start = !issued_reg;
        alu_op    = OP_SUB;
        alu_a     = sext(bin_reg);
        alu_b     = sext(blast_reg);
      end
      PC_LP_ADD: begin
        alu_start = !issued_reg;
        alu_a     = sext(integ_reg);
        alu_b     = sext(inc_reg);
      end
      PC_LP_HOLD: begin
        alu_start = !issued_reg;
        alu_op    = OP_RND;
        alu_shift = 7'd16;
      end
      PC_LP_U: begin
        alu_start = !issued_reg;
        alu_a     = sext(pterm_reg);
        alu_b     = sext(integ_new_reg);
      end
      PC_LP_RND: begin
        alu_start = !issued_reg;
        alu_op    = OP_RND;
        alu_a     = sext(u_reg);
        alu_shift = 7'd32;
      end
      PC_LP_DRIFT: begin
        alu_start = !issued_reg;
        alu_op    = OP_SUB;
        alu_a     = sext(integ_new_reg);
        alu_b     = sext(integ_reg);
      end
      PC_GM_LO: begin
        alu_start = !issued_reg;
        alu_op    = OP_MUL;
        alu_a     = {{(W - 33) {1'b0}}, gain_mant(gm_gain_reg)};
        alu_b     = {{(W - 32) {1'b0}}, gm_x_reg[31:0]};
      end
      PC_GM_HI: begin
        alu_start = !issued_reg;
        alu_op    = OP_MUL;
        alu_a     = {{(W - 33) {1'b0}}, gain_mant(gm_gain_reg)};
        alu_b     = {{(W - 33) {1'b0}}, gm_x_reg[63], gm_x_reg[63:32]};
      end
      PC_GM_ADD, PC_DP_ADD: begin
        alu_start = !issued_reg;
        alu_a     = {hi_part_reg[63:0], 32'd0};
        alu_b     = tmp_reg;
      end
      PC_GM_RND: begin
        alu_start = !issued_reg;
        alu_op    = OP_RND;
        alu_shift = {2'b00, gm_gain_reg[31:27]} + 7'd8;
      end
      PC_DP_LO: begin
        alu_start = !issued_reg;
        alu_op    = OP_MUL;
        alu_a     = {{(W - 32) {1'b0}}, drift_reg[31:0]};
        alu_b     = {{(W - `MW_PERIOD_MS_W) {1'b0}}, period_reg};
      end
      PC_DP_HI: begin
        alu_start = !issued_reg;
        alu_op    = OP_MUL;
        alu_a     = {{(W - 33) {1'b0}}, drift_reg[63], drift_reg[63:32]};
        alu_b     = {{(W - `MW_PERIOD_MS_W) {1'b0}}, period_reg};
      end
      PC_RA_DIV: begin
        div_start = !issued_reg;
        div_numer = rate_in_over ? {RATE_IN_MAX[W-17:0], 16'd0} : {tmp_reg[W-17:0], 16'd0};
      end
      PC_RA_INC: begin
        alu_start = !issued_reg;
        alu_a     = div_quot;
        alu_b     = {{(W - 1) {1'b0}}, rate_round_up};
      end
      PC_FI_SUB: begin
        alu_start = !issued_reg;
        alu_op    = OP_SUB;
        alu_b     = sext(filt_value);
      end
      PC_FI_RND: begin
        alu_start = !issued_reg;
        alu_op    = OP_RND;
        alu_shift = {2'b00, filt_shift};
      end
      PC_FI_ADD: begin
        alu_start = !issued_reg;
        alu_a     = sext(filt_value);
        alu_b     = tmp_reg;
      end
      default: begin
      end
    endcase
  end

  wire step_done = alu_done || div_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      steer_reg            <= `MW_STEER_NORMAL;
      kp_reg               <= {`MW_GAIN_W{1'b0}};
      ki_reg               <= {`MW_GAIN_W{1'b0}};
      avg_shift_reg        <= {`MW_SHIFT_W{1'b0}};
      rate_shift_reg       <= {`MW_SHIFT_W{1'b0}};
      drift_shift_reg      <= {`MW_SHIFT_W{1'b0}};
      preset_arm_reg       <= 1'b0;
      preset_reg           <= {`MW_BIAS_W{1'b0}};
      wait_valid_reg       <= 1'b0;
      wait_steer_reg       <= `MW_STEER_NORMAL;
      wait_kp_reg          <= {`MW_GAIN_W{1'b0}};
      wait_ki_reg          <= {`MW_GAIN_W{1'b0}};
      wait_avg_shift_reg   <= {`MW_SHIFT_W{1'b0}};
      wait_rate_shift_reg  <= {`MW_SHIFT_W{1'b0}};
      wait_drift_shift_reg <= {`MW_SHIFT_W{1'b0}};
      wait_preset_arm_reg  <= 1'b0;
      wait_preset_reg      <= {`MW_BIAS_W{1'b0}};
      integ_reg            <= {`MW_BIAS_W{1'b0}};
      integ_new_reg        <= {`MW_BIAS_W{1'b0}};
      drift_reg            <= {`MW_RATE_W{1'b0}};
      rate_reg             <= {`MW_RATE_W{1'b0}};
      bavg_reg             <= {`MW_BIAS_W{1'b0}};
      blast_reg            <= {`MW_BIAS_W{1'b0}};
      bin_reg              <= {`MW_BIAS_W{1'b0}};
      x_reg                <= {`MW_BIAS_W{1'b0}};
      inc_reg              <= {`MW_BIAS_W{1'b0}};
      pterm_reg            <= {`MW_BIAS_W{1'b0}};
      u_reg                <= {`MW_BIAS_W{1'b0}};
      gm_keep_reg          <= {`MW_BIAS_W{1'b0}};
      tmp_reg              <= {W{1'b0}};
      hi_part_reg          <= {`MW_BIAS_W{1'b0}};
      word_reg             <= {WORD_W{1'b0}};
      dac_word_reg         <= {`MW_DAC_W{1'b0}};
      pc_reg               <= PC_IDLE;
      early_reg            <= 1'b1;
      word_carry_reg       <= 1'b0;
      ret_reg              <= PC_IDLE;
      issued_reg           <= 1'b0;
      gm_gain_reg          <= {`MW_GAIN_W{1'b0}};
      gm_x_reg             <= {`MW_BIAS_W{1'b0}};
      filt_sel_reg         <= FILT_RATE;
      neg_reg              <= 1'b0;
      refused_reg          <= 1'b0;
      valid_reg            <= 1'b0;
      period_reg           <= {`MW_PERIOD_MS_W{1'b0}};
      period_prev_reg      <= {`MW_PERIOD_MS_W{1'b0}};
      valid_prev_reg       <= 1'b0;
      hold_reg             <= 1'b0;
      hold_new_reg         <= 1'b0;
      measure_reg          <= 1'b0;
      auto_reg             <= 1'b0;
      miss_reg             <= {`MW_HOLD_N_W{1'b0}};
      kpeff_reg            <= {`MW_GAIN_W{1'b0}};
      kpeff_new_reg        <= {`MW_GAIN_W{1'b0}};
      ki_mag_reg           <= {MANT_W{1'b0}};
      avg_init_reg         <= 1'b0;
      word_run_reg         <= 1'b0;
      step_acc_reg         <= {`MW_STEP_W{1'b0}};
      step_d1_reg          <= 1'b0;
      quiet_reg            <= 32'd0;
      iref_reg             <= {`MW_BIAS_W{1'b0}};
      entry_reg            <= 1'b0;
      step_d1_ticks_reg    <= {`MW_STEP_W{1'b0}};
      center_reg           <= `MW_RST_DAC_CENTER;
      min_reg              <= `MW_RST_DAC_MIN;
      max_reg              <= `MW_RST_DAC_MAX;
      done_reg             <= 1'b0;
      dac_valid_reg        <= 1'b0;
      sat_hi_reg           <= 1'b0;
      sat_lo_reg           <= 1'b0;
      sat_evt_reg          <= 1'b0;
      clamp_reg            <= 1'b0;
      hold_evt_reg         <= 1'b0;
      auto_evt_reg         <= 1'b0;
      lim_hi_reg           <= {LIM_W{1'b0}};
      lim_lo_reg           <= {LIM_W{1'b0}};
    end else begin
      done_reg      <= 1'b0;
      dac_valid_reg <= 1'b0;
      sat_evt_reg   <= 1'b0;
      hold_evt_reg  <= 1'b0;

      center_reg    <= cfg_dac_center;
      min_reg       <= cfg_dac_min;
      max_reg       <= cfg_dac_max;
      lim_hi_reg    <= {1'b0, max_reg} - {1'b0, center_reg};
      lim_lo_reg    <= {1'b0, min_reg} - {1'b0, center_reg};

      // shadow copies at the edge
      if (edge_stb) begin
        wait_valid_reg       <= 1'b1;
        wait_steer_reg       <= shd_steer;
        wait_kp_reg          <= shd_kp;
        wait_ki_reg          <= shd_ki;
        wait_avg_shift_reg   <= shd_avg_shift;
        wait_rate_shift_reg  <= shd_rate_shift;
        wait_drift_shift_reg <= shd_drift_shift;
      end
      if (edge_stb && shd_preset_arm) begin
        wait_preset_arm_reg <= 1'b1;
        wait_preset_reg     <= shd_preset;
      end

      // time steps are registered first; applied directly up to the decision step, then summed
      step_d1_reg       <= tstep_stb;
      step_d1_ticks_reg <= tstep_ticks;
      if (early_reg) begin
        step_acc_reg <= {`MW_STEP_W{1'b0}};
        if (step_d1_reg) begin
          blast_reg[63:32] <= blast_reg[63:32] + step_d1_ticks_reg;
          bavg_reg[63:32]  <= bavg_reg[63:32] + step_d1_ticks_reg;
        end
      end else if (step_d1_reg) begin
        step_acc_reg <= step_acc_reg + step_d1_ticks_reg;
      end

      if (step_done) begin
        issued_reg <= 1'b0;
      end else if (alu_start || div_start) begin
        issued_reg <= 1'b1;
      end

      case (pc_reg)
        PC_IDLE: begin
          if (sol_done) begin
            valid_reg      <= sol_valid;
            bin_reg[31:0]  <= sol_bias[31:0];
            bin_reg[63:32] <= sol_bias[63:32];
            period_reg     <= act_period_ms;
            if (wait_valid_reg && !edge_stb) begin
              wait_valid_reg <= 1'b0;
            end
            if (wait_valid_reg) begin
              steer_reg       <= wait_steer_reg;
              kp_reg          <= wait_kp_reg;
              ki_reg          <= wait_ki_reg;
              avg_shift_reg   <= wait_avg_shift_reg;
              rate_shift_reg  <= wait_rate_shift_reg;
              drift_shift_reg <= wait_drift_shift_reg;
            end
            if (wait_preset_arm_reg) begin
              preset_arm_reg <= 1'b1;
              preset_reg     <= wait_preset_reg;
              if (!(edge_stb && shd_preset_arm)) begin
                wait_preset_arm_reg <= 1'b0;
              end
            end
            pc_reg <= PC_DECIDE;
          end
        end

        PC_DECIDE: begin
          // a step in the sol_done clock moves the new bias as well
          if (step_d1_reg) begin
            bin_reg[63:32] <= bin_reg[63:32] + step_d1_ticks_reg;
          end
          if (!steering || valid_reg) begin
            miss_reg <= {`MW_HOLD_N_W{1'b0}};
          end else begin
            miss_reg <= miss_next;
          end
          auto_reg      <= auto_next;
          auto_evt_reg  <= auto_enter;
          hold_new_reg  <= hold_next;
          measure_reg   <= measure_next;
          kpeff_new_reg <= (hold_next || measure_next) ? {`MW_GAIN_W{1'b0}} : kp_reg;
          ki_mag_reg    <= ki_mant[MANT_W-1] ? (~ki_mant + 1'b1) : ki_mant;
          refused_reg   <= 1'b0;
          word_run_reg  <= 1'b0;
          early_reg     <= 1'b0;
          pc_reg        <= PC_TRANS;
        end

        // gain transition
        PC_TRANS: begin
          if (kpeff_new_reg != kpeff_reg) begin
            quiet_reg <= quiet_start;
          end
          entry_reg <= hold_new_reg && !hold_reg;
          if (hold_new_reg && !hold_reg) begin
            if (ki_mant == {MANT_W{1'b0}}) begin
              x_reg  <= {`MW_BIAS_W{1'b0}};
              pc_reg <= PC_TR_GOLD;
            end else begin
              ret_reg <= PC_BSS_ABS;
              pc_reg  <= PC_DP_LO;
            end
          end else if (kpeff_new_reg != kpeff_reg) begin
            x_reg  <= blast_reg;
            pc_reg <= PC_TR_GOLD;
          end else begin
            pc_reg <= PC_PRESET;
          end
        end

        PC_BSS_ABS: begin
          if (!issued_reg) begin
            neg_reg <= tmp_reg[W-1] ^ ki_mant[MANT_W-1];
          end
          if (!tmp_reg[W-1] && !issued_reg) begin
            pc_reg <= PC_BSS_DIV;
          end else if (alu_done) begin
            tmp_reg <= alu_result;
            pc_reg  <= PC_BSS_DIV;
          end
        end

        PC_BSS_DIV: begin
          if (div_done) begin
            pc_reg <= PC_BSS_RND;
          end
        end

        PC_BSS_RND: begin
          if (alu_done) begin
            tmp_reg <= alu_result;
            pc_reg  <= PC_BSS_SAT;
          end
        end

        PC_BSS_SAT: begin
          if (bss_over) begin
            tmp_reg <= BSS_MAX;
          end
          pc_reg <= neg_reg ? PC_BSS_NEG : PC_TR_GOLD;
          if (!neg_reg) begin
            x_reg <= bss_over ? BSS_MAX[63:0] : tmp_reg[63:0];
          end
        end

        PC_BSS_NEG: begin
          if (alu_done) begin
            x_reg  <= alu_result[63:0];
            pc_reg <= PC_TR_GOLD;
          end
        end

        PC_TR_GOLD: begin
          gm_gain_reg <= kpeff_reg;
          gm_x_reg    <= x_reg;
          ret_reg     <= PC_TR_GNEW;
          pc_reg      <= PC_GM_LO;
        end

        PC_TR_GNEW: begin
          gm_keep_reg <= gm_x_reg;
          gm_gain_reg <= kpeff_new_reg;
          gm_x_reg    <= x_reg;
          ret_reg     <= PC_TR_SUB;
          pc_reg      <= PC_GM_LO;
        end

        PC_TR_SUB: begin
          if (alu_done) begin
            tmp_reg <= alu_result;
            pc_reg  <= PC_TR_ADD;
          end
        end

        PC_TR_ADD: begin
          if (alu_done) begin
            tmp_reg <= alu_result;
            pc_reg  <= PC_TR_BOUND;
          end
        end

        PC_TR_BOUND: begin
          integ_reg <= bound_out;
          pc_reg    <= PC_PRESET;
        end

        PC_PRESET: begin
          if (preset_arm_reg) begin
            quiet_reg      <= quiet_start;
            integ_reg      <= bound_out;
            iref_reg       <= bound_out;
            preset_arm_reg <= 1'b0;
          end
          pc_reg <= PC_MEAS;
        end

        // measurement filters
        PC_MEAS: begin
          if (!valid_reg) begin
            pc_reg <= PC_LOOP;
          end else if (same_period) begin
            pc_reg <= PC_RT_SUB;
          end else begin
            pc_reg <= PC_AVG;
          end
        end

        PC_RT_SUB: begin
          if (alu_done) begin
            tmp_reg <= alu_result;
            ret_reg <= PC_RT_FILT;
            pc_reg  <= PC_RA_ABS;
          end
        end

        PC_RT_FILT: begin
          filt_sel_reg <= FILT_RATE;
          ret_reg      <= PC_RT_WRITE;
          pc_reg       <= PC_FI_SUB;
        end

        PC_RT_WRITE: begin
          rate_reg <= tmp_reg[63:0];
          pc_reg   <= PC_AVG;
        end

        PC_AVG: begin
          if (!avg_init_reg) begin
            bavg_reg     <= bin_reg;
            avg_init_reg <= 1'b1;
            pc_reg       <= PC_LOOP;
          end else begin
            tmp_reg      <= sext(bin_reg);
            filt_sel_reg <= FILT_AVG;
            ret_reg      <= PC_AVG_WRITE;
            pc_reg       <= PC_FI_SUB;
          end
        end

        PC_AVG_WRITE: begin
          bavg_reg <= tmp_reg[63:0];
          pc_reg   <= PC_LOOP;
        end

        // integrator and word
        PC_LOOP: begin
          if (hold_new_reg) begin
            pterm_reg <= {`MW_BIAS_W{1'b0}};
            ret_reg   <= PC_LP_HOLD;
            pc_reg    <= PC_DP_LO;
          end else if (!measure_reg && valid_reg) begin
            gm_gain_reg <= ki_reg;
            gm_x_reg    <= bin_reg;
            ret_reg     <= PC_LP_PTERM;
            pc_reg      <= PC_GM_LO;
          end else begin
            pc_reg <= PC_IREF;
          end
        end

        PC_LP_PTERM: begin
          inc_reg     <= gm_x_reg;
          gm_gain_reg <= kp_reg;
          gm_x_reg    <= bin_reg;
          ret_reg     <= PC_LP_KEEP;
          pc_reg      <= PC_GM_LO;
        end

        PC_LP_KEEP: begin
          pterm_reg <= gm_x_reg;
          pc_reg    <= PC_LP_ADD;
        end

        PC_LP_HOLD: begin
          if (alu_done) begin
            inc_reg <= alu_result[63:0];
            pc_reg  <= PC_LP_ADD;
          end
        end

        PC_LP_ADD: begin
          if (alu_done) begin
            tmp_reg <= alu_result;
            pc_reg  <= PC_LP_BOUND;
          end
        end

        PC_LP_BOUND: begin
          integ_new_reg <= bound_out;
          pc_reg        <= PC_LP_U;
        end

        PC_LP_U: begin
          if (alu_done) begin
            u_reg  <= sat64(alu_result);
            pc_reg <= PC_LP_RND;
          end
        end

        PC_LP_RND: begin
          if (alu_done) begin
            tmp_reg <= alu_result;
            pc_reg  <= PC_LP_WORD;
          end
        end

        // word in two limbs: the centre, then the carry into the upper bits
        PC_LP_WORD: begin
          {word_carry_reg, word_reg[`MW_DAC_W-1:0]} <= {1'b0, center_reg} +
              {1'b0, tmp_reg[`MW_DAC_W-1:0]};
          pc_reg <= PC_LP_WORD_HI;
        end

        PC_LP_WORD_HI: begin
          word_reg[WORD_W-1:`MW_DAC_W] <= tmp_reg[WORD_W-1:`MW_DAC_W] +
              {{(WORD_W - `MW_DAC_W - 1) {1'b0}}, word_carry_reg};
          pc_reg <= PC_LP_CHECK;
        end

        PC_LP_CHECK: begin
          if (!refused_reg && ((word_above && inc_pos) || (word_below && inc_neg))) begin
            refused_reg   <= 1'b1;
            integ_new_reg <= integ_reg;
            pc_reg        <= PC_LP_U;
          end else if (!hold_new_reg && same_period && (quiet_reg == 32'd0)) begin
            pc_reg <= PC_LP_DRIFT;
          end else begin
            pc_reg <= PC_LP_COMMIT;
          end
        end

        PC_LP_DRIFT: begin
          if (alu_done) begin
            tmp_reg <= alu_result;
            ret_reg <= PC_DR_FILT;
            pc_reg  <= PC_RA_ABS;
          end
        end

        PC_DR_FILT: begin
          filt_sel_reg <= FILT_DRIFT;
          ret_reg      <= PC_DR_WRITE;
          pc_reg       <= PC_FI_SUB;
        end

        PC_DR_WRITE: begin
          drift_reg <= drift_clamped;
          pc_reg    <= PC_LP_COMMIT;
        end

        PC_LP_COMMIT: begin
          integ_reg    <= integ_new_reg;
          word_run_reg <= 1'b1;
          pc_reg       <= PC_CLAMP;
        end

        PC_CLAMP: begin
          if (word_above) begin
            dac_word_reg <= max_reg;
          end else if (word_below) begin
            dac_word_reg <= min_reg;
          end else begin
            dac_word_reg <= word_reg[`MW_DAC_W-1:0];
          end
          sat_hi_reg <= word_above;
          sat_lo_reg <= !word_above && word_below;
          clamp_reg  <= word_above || word_below;
          pc_reg     <= PC_IREF;
        end

        // reference integrator: follows I while the drift is learned, else runs on the drift
        PC_IREF: begin
          if (word_run_reg && !hold_new_reg && (quiet_reg == 32'd0)) begin
            iref_reg <= integ_reg;
            pc_reg   <= PC_BOOK;
          end else begin
            ret_reg <= PC_IR_RND;
            pc_reg  <= PC_DP_LO;
          end
        end

        PC_IR_RND: begin
          if (alu_done) begin
            tmp_reg <= alu_result;
            pc_reg  <= PC_IR_ADD;
          end
        end

        PC_IR_ADD: begin
          if (alu_done) begin
            tmp_reg <= alu_result;
            pc_reg  <= PC_IR_BOUND;
          end
        end

        PC_IR_BOUND: begin
          iref_reg <= bound_out;
          pc_reg   <= PC_BOOK;
        end

        // book only in a clock without a step in it or pending, so the sum is complete
        PC_BOOK: begin
          if (!tstep_stb && !step_d1_reg) begin
            if (valid_reg) begin
              blast_reg[31:0]  <= bin_reg[31:0];
              blast_reg[63:32] <= bin_reg[63:32] + step_acc_reg;
            end else begin
              blast_reg[63:32] <= blast_reg[63:32] + step_acc_reg;
            end
            bavg_reg[63:32] <= bavg_reg[63:32] + step_acc_reg;
            valid_prev_reg  <= valid_reg;
            period_prev_reg <= period_reg;
            hold_reg        <= hold_new_reg;
            kpeff_reg       <= kpeff_new_reg;
            if ((quiet_reg != 32'd0) && word_run_reg && !hold_new_reg) begin
              quiet_reg <= quiet_reg - 32'd1;
            end
            done_reg      <= 1'b1;
            dac_valid_reg <= word_run_reg;
            hold_evt_reg  <= auto_evt_reg;
            sat_evt_reg   <= word_run_reg && clamp_reg;
            early_reg     <= 1'b1;
            pc_reg        <= PC_IDLE;
          end
        end

        // gain product: gmul(gm_gain, gm_x) into gm_x
        PC_GM_LO: begin
          if (alu_done) begin
            tmp_reg <= alu_result;
            pc_reg  <= PC_GM_HI;
          end
        end

        PC_GM_HI: begin
          if (alu_done) begin
            hi_part_reg <= alu_result[63:0];
            pc_reg      <= PC_GM_ADD;
          end
        end

        PC_GM_ADD: begin
          if (alu_done) begin
            tmp_reg <= alu_result;
            pc_reg  <= PC_GM_RND;
          end
        end

        PC_GM_RND: begin
          if (alu_done) begin
            gm_x_reg <= sat64(alu_result);
            pc_reg   <= ret_reg;
          end
        end

        // drift times period into tmp
        PC_DP_LO: begin
          if (alu_done) begin
            tmp_reg <= alu_result;
            pc_reg  <= PC_DP_HI;
          end
        end

        PC_DP_HI: begin
          if (alu_done) begin
            hi_part_reg <= alu_result[63:0];
            pc_reg      <= PC_DP_ADD;
          end
        end

        PC_DP_ADD: begin
          if (alu_done) begin
            tmp_reg <= alu_result;
            pc_reg  <= ret_reg;
          end
        end

        // change per epoch to change per ms, tmp in and out
        PC_RA_ABS: begin
          if (!issued_reg) begin
            neg_reg <= tmp_reg[W-1];
          end
          if (!tmp_reg[W-1] && !issued_reg) begin
            pc_reg <= PC_RA_DIV;
          end else if (alu_done) begin
            tmp_reg <= alu_result;
            pc_reg  <= PC_RA_DIV;
          end
        end

        PC_RA_DIV: begin
          if (div_done) begin
            pc_reg <= PC_RA_INC;
          end
        end

        PC_RA_INC: begin
          if (alu_done) begin
            tmp_reg <= alu_result;
            pc_reg  <= neg_reg ? PC_RA_NEG : ret_reg;
          end
        end

        PC_RA_NEG: begin
          if (alu_done) begin
            tmp_reg <= alu_result;
            pc_reg  <= ret_reg;
          end
        end

        // filter step: tmp = filt(value, tmp, shift)
        PC_FI_SUB: begin
          if (alu_done) begin
            tmp_reg <= alu_result;
            pc_reg  <= PC_FI_RND;
          end
        end

        PC_FI_RND: begin
          if (alu_done) begin
            tmp_reg <= alu_result;
            pc_reg  <= PC_FI_ADD;
          end
        end

        PC_FI_ADD: begin
          if (alu_done) begin
            tmp_reg <= alu_result;
            pc_reg  <= ret_reg;
          end
        end

        default: begin
          early_reg <= 1'b1;
          pc_reg    <= PC_IDLE;
        end
      endcase
    end
  end

  assign preset_evt    = edge_stb && shd_preset_arm;
  assign m_dac_valid   = dac_valid_reg;
  assign m_dac_word    = dac_word_reg;
  assign disc_done     = done_reg;
  assign disc_bias     = blast_reg;
  assign disc_rate     = hold_reg ? {`MW_RATE_W{1'b0}} : rate_reg;
  assign holdover      = hold_reg;
  assign stat_integ    = integ_reg;
  assign stat_drift    = drift_reg;
  assign stat_bavg     = bavg_reg;
  assign stat_dac_word = sent_word;
  assign sat_hi        = sat_hi_reg;
  assign sat_lo        = sat_lo_reg;
  assign sat_evt       = sat_evt_reg;
  assign holdover_evt  = hold_evt_reg;

endmodule
