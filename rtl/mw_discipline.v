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
    input wire [`MW_BIAS_W-1:0] sol_toffs,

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

  // sequencer steps
  localparam PC_IDLE = 6'd0;
  localparam PC_DECIDE = 6'd1;
  localparam PC_TRANS = 6'd2;
  localparam PC_PRESET = 6'd13;
  localparam PC_MEAS = 6'd14;
  localparam PC_LOOP = 6'd20;
  localparam PC_BOOK = 6'd34;
  localparam PC_IREF = 6'd36;

  // active copies of the shadow registers
  wire [    `MW_STEER_W-1:0] steer;
  wire [     `MW_GAIN_W-1:0] kp;
  wire [     `MW_GAIN_W-1:0] ki;
  wire [    `MW_SHIFT_W-1:0] avg_shift;
  wire [    `MW_SHIFT_W-1:0] rate_shift;
  wire [    `MW_SHIFT_W-1:0] drift_shift;
  wire                       preset_armed;
  wire [     `MW_BIAS_W-1:0] preset;

  // loop state
  reg  [     `MW_BIAS_W-1:0] integ_reg;
  reg  [     `MW_RATE_W-1:0] drift_reg;
  reg  [     `MW_RATE_W-1:0] rate_reg;
  reg  [     `MW_BIAS_W-1:0] toffs_last_reg;
  reg                        slew_reg;

  // control
  reg  [                5:0] pc_reg;
  reg                        early_reg;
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

  // reference values
  wire                       rested;
  wire [     `MW_BIAS_W-1:0] iref;
  wire [     `MW_GAIN_W-1:0] kp_ref;
  wire [     `MW_GAIN_W-1:0] ki_ref;
  wire [`MW_PERIOD_MS_W-1:0] period_ref;

  // results
  reg                        done_reg;
  reg                        dac_valid_reg;
  reg                        sat_evt_reg;
  reg                        hold_evt_reg;
  reg                        auto_evt_reg;

  mw_disc_shadow u_shadow (
      .clk            (clk),
      .rst_n          (rst_n),
      .edge_stb       (edge_stb),
      .shd_steer      (shd_steer),
      .shd_kp         (shd_kp),
      .shd_ki         (shd_ki),
      .shd_avg_shift  (shd_avg_shift),
      .shd_rate_shift (shd_rate_shift),
      .shd_drift_shift(shd_drift_shift),
      .shd_preset     (shd_preset),
      .shd_preset_arm (shd_preset_arm),
      .apply          ((pc_reg == PC_IDLE) && sol_done),
      .preset_take    ((pc_reg == PC_PRESET) && preset_armed),
      .steer          (steer),
      .kp             (kp),
      .ki             (ki),
      .avg_shift      (avg_shift),
      .rate_shift     (rate_shift),
      .drift_shift    (drift_shift),
      .preset_arm     (preset_armed),
      .preset         (preset)
  );

  // shared arithmetic, lent to the steps while they run
  wire         loop_start;
  wire [  2:0] loop_kind;
  wire [  1:0] loop_op;
  wire [W-1:0] loop_a;
  wire [W-1:0] loop_b;
  wire [  6:0] loop_shift;
  wire         loop_run = (pc_reg == PC_LOOP);
  wire [W-1:0] loop_value;
  wire         trans_run = (pc_reg == PC_TRANS);
  wire         trans_start;
  wire [  2:0] trans_kind;
  wire [  1:0] trans_op;
  wire [W-1:0] trans_a;
  wire [W-1:0] trans_b;
  wire [  6:0] trans_shift;
  wire [W-1:0] trans_value;
  wire         meas_run = (pc_reg == PC_MEAS);
  wire         meas_start;
  wire [  2:0] meas_kind;
  wire [  1:0] meas_op;
  wire [W-1:0] meas_a;
  wire [W-1:0] meas_b;
  wire [  6:0] meas_shift;
  wire         ref_start;
  wire [  2:0] ref_kind;
  wire [  1:0] ref_op;
  wire [W-1:0] ref_a;
  wire [W-1:0] ref_b;
  wire [  6:0] ref_shift;
  wire [W-1:0] ref_value;
  wire [ 33:0] loop_word;
  wire         math_done;
  wire [W-1:0] math_result;

  mw_disc_math u_math (
      .clk   (clk),
      .rst_n (rst_n),
      .start (loop_run ? loop_start : trans_run ? trans_start : meas_run ? meas_start : ref_start),
      .kind  (loop_run ? loop_kind : trans_run ? trans_kind : meas_run ? meas_kind : ref_kind),
      .op    (loop_run ? loop_op : trans_run ? trans_op : meas_run ? meas_op : ref_op),
      .a     (loop_run ? loop_a : trans_run ? trans_a : meas_run ? meas_a : ref_a),
      .b     (loop_run ? loop_b : trans_run ? trans_b : meas_run ? meas_b : ref_b),
      .shift (loop_run ? loop_shift : trans_run ? trans_shift : meas_run ? meas_shift : ref_shift),
      .period(trans_run ? period_ref : period_reg),
      .done  (math_done),
      .result(math_result)
  );

  // kept biases, corrected for time steps
  wire [`MW_BIAS_W-1:0] bin;
  wire [`MW_BIAS_W-1:0] blast;
  wire [`MW_BIAS_W-1:0] bavg;
  wire                  book_ready;
  wire [`MW_BIAS_W-1:0] bias_shown;
  wire [`MW_BIAS_W-1:0] bavg_shown;
  wire                  bavg_write;
  wire [`MW_BIAS_W-1:0] meas_value;

  mw_disc_step u_step (
      .clk        (clk),
      .rst_n      (rst_n),
      .tstep_stb  (tstep_stb),
      .tstep_ticks(tstep_ticks),
      .early      (early_reg),
      .decide     (pc_reg == PC_DECIDE),
      .book       (pc_reg == PC_BOOK),
      .valid      (valid_reg),
      .load       ((pc_reg == PC_IDLE) && sol_done),
      .sol_bias   (sol_bias),
      .bavg_write (bavg_write),
      .bavg_value (meas_value),
      .bias       (bin),
      .blast      (blast),
      .bavg       (bavg),
      .book_ready (book_ready),
      .bias_shown (bias_shown),
      .bavg_shown (bavg_shown)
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

  // limits, integrator bound and drift clamp
  wire [ `MW_DAC_W-1:0] dac_center;
  wire [ `MW_DAC_W-1:0] dac_min;
  wire [ `MW_DAC_W-1:0] dac_max;
  wire [`MW_BIAS_W-1:0] bound_out;
  wire [`MW_RATE_W-1:0] drift_clamped;
  wire                  word_above;
  wire                  word_below;

  mw_disc_limits u_limits (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_dac_center(cfg_dac_center),
      .cfg_dac_min(cfg_dac_min),
      .cfg_dac_max(cfg_dac_max),
      .center(dac_center),
      .dac_min(dac_min),
      .dac_max(dac_max),
      .bound_in((pc_reg == PC_PRESET) ? {{(W - `MW_BIAS_W) {preset[`MW_BIAS_W-1]}}, preset} :
          loop_run ? loop_value : trans_run ? trans_value : ref_value),
      .bound_out(bound_out),
      .drift_in(loop_value),
      .drift_out(drift_clamped),
      .word(loop_word),
      .word_above(word_above),
      .word_below(word_below)
  );

  // epoch decisions
  wire steering = (steer == `MW_STEER_NORMAL);
  wire [`MW_HOLD_N_W-1:0] miss_next = (miss_reg == {`MW_HOLD_N_W{1'b1}}) ? miss_reg :
      miss_reg + 1'b1;
  wire auto_enter = steering && !valid_reg && (cfg_hold_n != {`MW_HOLD_N_W{1'b0}}) &&
      (miss_next >= cfg_hold_n) && !auto_reg;
  wire auto_next = steering && !valid_reg && (auto_reg || auto_enter);
  wire hold_next = (steer == `MW_STEER_HOLDOVER) || auto_next;
  wire measure_next = steer[1];
  wire same_period = valid_prev_reg && (period_reg == period_prev_reg);

  // measurement filter steps
  wire meas_done;
  wire rate_write;

  mw_disc_meas u_meas (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (meas_run),
      .done       (meas_done),
      .valid      (valid_reg),
      .same_period(same_period),
      .bias       (bin),
      .blast      (blast),
      .rate       (rate_reg),
      .bavg       (bavg),
      .rate_shift (rate_shift),
      .avg_shift  (avg_shift),
      .math_start (meas_start),
      .math_kind  (meas_kind),
      .math_op    (meas_op),
      .math_a     (meas_a),
      .math_b     (meas_b),
      .math_shift (meas_shift),
      .math_done  (math_done),
      .math_result(math_result),
      .rate_write (rate_write),
      .bavg_write (bavg_write),
      .value      (meas_value)
  );

  // gain transition steps
  wire trans_done;
  wire trans_write;

  mw_disc_trans u_trans (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (trans_run),
      .done       (trans_done),
      .hold       (hold_reg),
      .hold_new   (hold_new_reg),
      .kpeff      (kpeff_reg),
      .kpeff_new  (kpeff_new_reg),
      .kp_ref     (kp_ref),
      .ki_ref     (ki_ref),
      .drift      (drift_reg),
      .blast      (blast),
      .integ      (integ_reg),
      .iref       (iref),
      .math_start (trans_start),
      .math_kind  (trans_kind),
      .math_op    (trans_op),
      .math_a     (trans_a),
      .math_b     (trans_b),
      .math_shift (trans_shift),
      .math_done  (math_done),
      .math_result(math_result),
      .value      (trans_value),
      .integ_write(trans_write)
  );

  // integrator and word steps
  wire loop_done;
  wire integ_write;
  wire [`MW_BIAS_W-1:0] integ_new;
  wire drift_write;
  wire word_run;
  // read by the bound checker alone
  /* verilator lint_off UNUSEDSIGNAL */
  wire loop_clamp;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`MW_DAC_W-1:0] dac_word;
  wire loop_sat_hi;
  wire loop_sat_lo;
  wire clamped;

  mw_disc_loop u_loop (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (loop_run),
      .done       (loop_done),
      .hold       (hold_new_reg),
      .measure    (measure_reg),
      .valid      (valid_reg),
      .drift_learn(!hold_new_reg && same_period && rested),
      .bias       (bin),
      .kp         (kp),
      .ki         (ki),
      .integ      (integ_reg),
      .drift      (drift_reg),
      .drift_shift(drift_shift),
      .dac_center (dac_center),
      .dac_min    (dac_min),
      .dac_max    (dac_max),
      .math_start (loop_start),
      .math_kind  (loop_kind),
      .math_op    (loop_op),
      .math_a     (loop_a),
      .math_b     (loop_b),
      .math_shift (loop_shift),
      .math_done  (math_done),
      .math_result(math_result),
      .value      (loop_value),
      .bound_out  (bound_out),
      .word       (loop_word),
      .word_above (word_above),
      .word_below (word_below),
      .integ_write(integ_write),
      .integ_new  (integ_new),
      .drift_write(drift_write),
      .word_run   (word_run),
      .clamp_step (loop_clamp),
      .dac_word   (dac_word),
      .sat_hi     (loop_sat_hi),
      .sat_lo     (loop_sat_lo),
      .clamped    (clamped)
  );

  // reference integrator and drift rest, restarted by a gain change, a preset or a
  // moving transition offset
  wire rest_start = (trans_run && trans_done && (kpeff_new_reg != kpeff_reg)) ||
      ((pc_reg == PC_PRESET) && (preset_armed || slew_reg));
  wire ref_done;

  mw_disc_ref u_ref (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (pc_reg == PC_IREF),
      .done       (ref_done),
      .learn      (word_run && !hold_new_reg),
      .preset_take((pc_reg == PC_PRESET) && preset_armed),
      .rest_start (rest_start),
      .rest_count (book_ready && word_run && !hold_new_reg),
      .drift_shift(drift_shift),
      .rested     (rested),
      .integ      (integ_reg),
      .drift      (drift_reg),
      .kp         (kp),
      .ki         (ki),
      .period     (period_reg),
      .math_start (ref_start),
      .math_kind  (ref_kind),
      .math_op    (ref_op),
      .math_a     (ref_a),
      .math_b     (ref_b),
      .math_shift (ref_shift),
      .math_done  (math_done),
      .math_result(math_result),
      .value      (ref_value),
      .bound_out  (bound_out),
      .iref       (iref),
      .kp_ref     (kp_ref),
      .ki_ref     (ki_ref),
      .period_ref (period_ref)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      integ_reg       <= {`MW_BIAS_W{1'b0}};
      drift_reg       <= {`MW_RATE_W{1'b0}};
      rate_reg        <= {`MW_RATE_W{1'b0}};
      toffs_last_reg  <= {`MW_BIAS_W{1'b0}};
      slew_reg        <= 1'b0;
      pc_reg          <= PC_IDLE;
      early_reg       <= 1'b1;
      valid_reg       <= 1'b0;
      period_reg      <= {`MW_PERIOD_MS_W{1'b0}};
      period_prev_reg <= {`MW_PERIOD_MS_W{1'b0}};
      valid_prev_reg  <= 1'b0;
      hold_reg        <= 1'b0;
      hold_new_reg    <= 1'b0;
      measure_reg     <= 1'b0;
      auto_reg        <= 1'b0;
      miss_reg        <= {`MW_HOLD_N_W{1'b0}};
      kpeff_reg       <= {`MW_GAIN_W{1'b0}};
      kpeff_new_reg   <= {`MW_GAIN_W{1'b0}};
      done_reg        <= 1'b0;
      dac_valid_reg   <= 1'b0;
      sat_evt_reg     <= 1'b0;
      hold_evt_reg    <= 1'b0;
      auto_evt_reg    <= 1'b0;
    end else begin
      done_reg      <= 1'b0;
      dac_valid_reg <= 1'b0;
      sat_evt_reg   <= 1'b0;
      hold_evt_reg  <= 1'b0;

      // integrator and drift written by the loop steps
      if (integ_write) begin
        integ_reg <= integ_new;
      end
      if (trans_write) begin
        integ_reg <= bound_out;
      end
      if (drift_write) begin
        drift_reg <= drift_clamped;
      end
      if (rate_write) begin
        rate_reg <= meas_value;
      end

      case (pc_reg)
        PC_IDLE: begin
          if (sol_done) begin
            valid_reg  <= sol_valid;
            period_reg <= act_period_ms;
            slew_reg   <= sol_valid && (sol_toffs != toffs_last_reg);
            if (sol_valid) begin
              toffs_last_reg <= sol_toffs;
            end
            pc_reg <= PC_DECIDE;
          end
        end

        PC_DECIDE: begin
          if (!steering || valid_reg) begin
            miss_reg <= {`MW_HOLD_N_W{1'b0}};
          end else begin
            miss_reg <= miss_next;
          end
          auto_reg      <= auto_next;
          auto_evt_reg  <= auto_enter;
          hold_new_reg  <= hold_next;
          measure_reg   <= measure_next;
          kpeff_new_reg <= (hold_next || measure_next) ? {`MW_GAIN_W{1'b0}} : kp;
          early_reg     <= 1'b0;
          pc_reg        <= PC_TRANS;
        end

        // gain transition
        PC_TRANS: begin
          if (trans_done) begin
            pc_reg <= PC_PRESET;
          end
        end

        PC_PRESET: begin
          if (preset_armed) begin
            integ_reg <= bound_out;
          end
          pc_reg <= PC_MEAS;
        end

        // measurement filters
        PC_MEAS: begin
          if (meas_done) begin
            pc_reg <= PC_LOOP;
          end
        end

        // integrator and word
        PC_LOOP: begin
          if (loop_done) begin
            pc_reg <= PC_IREF;
          end
        end

        // reference integrator
        PC_IREF: begin
          if (ref_done) begin
            pc_reg <= PC_BOOK;
          end
        end

        // book only once the sum of the steps has settled
        PC_BOOK: begin
          if (book_ready) begin
            valid_prev_reg  <= valid_reg;
            period_prev_reg <= period_reg;
            hold_reg        <= hold_new_reg;
            kpeff_reg       <= kpeff_new_reg;
            done_reg        <= 1'b1;
            dac_valid_reg   <= word_run;
            hold_evt_reg    <= auto_evt_reg;
            sat_evt_reg     <= word_run && clamped;
            early_reg       <= 1'b1;
            pc_reg          <= PC_IDLE;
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
  assign m_dac_word    = dac_word;
  assign disc_done     = done_reg;
  assign disc_bias     = bias_shown;
  assign disc_rate     = hold_reg ? {`MW_RATE_W{1'b0}} : rate_reg;
  assign holdover      = hold_reg;
  assign stat_integ    = integ_reg;
  assign stat_drift    = drift_reg;
  assign stat_bavg     = bavg_shown;
  assign stat_dac_word = sent_word;
  assign sat_hi        = loop_sat_hi;
  assign sat_lo        = loop_sat_lo;
  assign sat_evt       = sat_evt_reg;
  assign holdover_evt  = hold_evt_reg;

endmodule
