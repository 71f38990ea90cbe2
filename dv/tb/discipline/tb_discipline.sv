`include "mw_defs.vh"

module tb_discipline;

  localparam WATCHDOG_CLOCKS = 200000;
  localparam EVENT_WINDOW = 16;

  logic clk = 0;
  always #5 clk = ~clk;

  logic rst_n;

  // unit inputs
  logic edge_stb;
  logic tstep_stb;
  logic [`MW_STEP_W-1:0] tstep_ticks;
  logic [`MW_PERIOD_MS_W-1:0] act_period_ms;
  logic sol_done;
  logic sol_valid;
  logic [`MW_BIAS_W-1:0] sol_bias;
  logic [`MW_BIAS_W-1:0] sol_toffs;
  logic [`MW_STEER_W-1:0] shd_steer;
  logic [`MW_GAIN_W-1:0] shd_kp;
  logic [`MW_GAIN_W-1:0] shd_ki;
  logic [`MW_SHIFT_W-1:0] shd_avg_shift;
  logic [`MW_SHIFT_W-1:0] shd_rate_shift;
  logic [`MW_SHIFT_W-1:0] shd_drift_shift;
  logic [`MW_BIAS_W-1:0] shd_preset;
  logic shd_preset_arm;
  logic [`MW_DAC_W-1:0] cfg_dac_center;
  logic [`MW_DAC_W-1:0] cfg_dac_min;
  logic [`MW_DAC_W-1:0] cfg_dac_max;
  logic [`MW_GAIN_W-1:0] cfg_aid_gain;
  logic [`MW_DAC_W-1:0] cfg_aid_ref;
  logic [`MW_HOLD_N_W-1:0] cfg_hold_n;
  logic spi_frame_start;
  logic [`MW_DAC_W-1:0] spi_frame_word;
  logic spi_frame_done;

  // unit outputs
  wire preset_evt;
  wire m_dac_valid;
  wire [`MW_DAC_W-1:0] m_dac_word;
  wire aid_valid;
  wire [`MW_NCO_W-1:0] carr_aid;
  wire [`MW_NCO_W-1:0] code_aid;
  wire [`MW_AID_REM_W-1:0] code_aid_rem;
  wire disc_done;
  wire [`MW_BIAS_W-1:0] disc_bias;
  wire [`MW_RATE_W-1:0] disc_rate;
  wire holdover;
  wire [`MW_BIAS_W-1:0] stat_integ;
  wire [`MW_RATE_W-1:0] stat_drift;
  wire [`MW_BIAS_W-1:0] stat_bavg;
  wire [`MW_DAC_W-1:0] stat_dac_word;
  wire sat_hi;
  wire sat_lo;
  wire sat_evt;
  wire holdover_evt;

  mw_discipline u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .edge_stb       (edge_stb),
      .tstep_stb      (tstep_stb),
      .tstep_ticks    (tstep_ticks),
      .act_period_ms  (act_period_ms),
      .sol_done       (sol_done),
      .sol_valid      (sol_valid),
      .sol_bias       (sol_bias),
      .sol_toffs      (sol_toffs),
      .shd_steer      (shd_steer),
      .shd_kp         (shd_kp),
      .shd_ki         (shd_ki),
      .shd_avg_shift  (shd_avg_shift),
      .shd_rate_shift (shd_rate_shift),
      .shd_drift_shift(shd_drift_shift),
      .shd_preset     (shd_preset),
      .shd_preset_arm (shd_preset_arm),
      .preset_evt     (preset_evt),
      .cfg_dac_center (cfg_dac_center),
      .cfg_dac_min    (cfg_dac_min),
      .cfg_dac_max    (cfg_dac_max),
      .cfg_aid_gain   (cfg_aid_gain),
      .cfg_aid_ref    (cfg_aid_ref),
      .cfg_hold_n     (cfg_hold_n),
      .m_dac_valid    (m_dac_valid),
      .m_dac_word     (m_dac_word),
      .spi_frame_start(spi_frame_start),
      .spi_frame_word (spi_frame_word),
      .spi_frame_done (spi_frame_done),
      .aid_valid      (aid_valid),
      .carr_aid       (carr_aid),
      .code_aid       (code_aid),
      .code_aid_rem   (code_aid_rem),
      .disc_done      (disc_done),
      .disc_bias      (disc_bias),
      .disc_rate      (disc_rate),
      .holdover       (holdover),
      .stat_integ     (stat_integ),
      .stat_drift     (stat_drift),
      .stat_bavg      (stat_bavg),
      .stat_dac_word  (stat_dac_word),
      .sat_hi         (sat_hi),
      .sat_lo         (sat_lo),
      .sat_evt        (sat_evt),
      .holdover_evt   (holdover_evt)
  );

  // dac spi master, 50 half periods of spi_half clocks a frame
  int spi_half = 2;
  logic spi_busy;
  logic spi_pending;
  logic [`MW_DAC_W-1:0] spi_pending_word;
  int spi_count;
  logic spi_next_start;

  always @(posedge clk) begin
    if (!rst_n) begin
      spi_busy = 1'b0;
      spi_pending = 1'b0;
      spi_count = 0;
      spi_frame_start <= 1'b0;
      spi_frame_done  <= 1'b0;
      spi_frame_word  <= '0;
    end else begin
      if (spi_frame_start) spi_pending = 1'b0;
      if (m_dac_valid) begin
        spi_pending = 1'b1;
        spi_pending_word = m_dac_word;
      end
      if (spi_busy) begin
        spi_count++;
        if (spi_count > 50 * spi_half) spi_busy = 1'b0;
      end
      spi_next_start = spi_pending && (!spi_busy || spi_count == 50 * spi_half);
      if (spi_next_start) begin
        spi_busy  = 1'b1;
        spi_count = 0;
        spi_frame_word <= spi_pending_word;
      end
      spi_frame_start <= spi_next_start;
      spi_frame_done  <= spi_busy && spi_count == 1 + 49 * spi_half;
    end
  end

  wire spi_idle = !spi_busy && !spi_pending;

  // word at the DAC output
  logic [`MW_DAC_W-1:0] last_sent_word = `MW_RST_DAC_CENTER;
  always @(posedge clk) if (spi_frame_done) last_sent_word <= spi_frame_word;

  // checking
  int checks = 0;
  int errors = 0;
  int line_number = 0;
  int epoch = 0;
  string scenario;

  task automatic check(input string name, input logic [127:0] got, input logic [127:0] expected);
    checks++;
    if (got !== expected) begin
      errors++;
      $display("MISMATCH line %0d epoch %0d %s: got %h expected %h", line_number, epoch, name, got,
               expected);
    end
  endtask

  // aid words change only with a frame end
  logic [`MW_NCO_W-1:0] aid_carr_seen;
  logic [`MW_NCO_W-1:0] aid_code_seen;
  logic [`MW_AID_REM_W-1:0] aid_rem_seen;
  int aid_changes = 0;

  always @(posedge clk) begin
    if (rst_n && !aid_valid && (carr_aid !== aid_carr_seen || code_aid !== aid_code_seen ||
                                code_aid_rem !== aid_rem_seen) && aid_changes > 0) begin
      errors++;
      $display("MISMATCH epoch %0d aid words changed without aid_valid", epoch);
    end
    if (rst_n) begin
      aid_carr_seen <= carr_aid;
      aid_code_seen <= code_aid;
      aid_rem_seen  <= code_aid_rem;
      aid_changes   <= 1;
    end else aid_changes <= 0;
  end

  always @(posedge clk) begin
    if (rst_n && spi_frame_done && !aid_valid) begin
      errors++;
      $display("MISMATCH epoch %0d aid_valid missing in the frame-done clock", epoch);
    end
    if (rst_n && aid_valid && !spi_frame_done) begin
      errors++;
      $display("MISMATCH epoch %0d aid_valid outside a frame-done clock", epoch);
    end
  end

  // disc_bias and stat_bavg change only with disc_done, or by exactly the step in the clock
  // after tstep_stb
  logic [`MW_BIAS_W-1:0] shown_bias_prev;
  logic [`MW_BIAS_W-1:0] shown_bavg_prev;
  logic shown_step_prev = 1'b0;
  logic [`MW_STEP_W-1:0] shown_ticks_prev;
  logic shown_run_prev = 1'b0;
  int shown_steps = 0;

  logic [`MW_BIAS_W-1:0] shown_bias_expected;
  logic [`MW_BIAS_W-1:0] shown_bavg_expected;

  always @(posedge clk) begin
    shown_bias_expected = {shown_bias_prev[63:32] + shown_ticks_prev, shown_bias_prev[31:0]};
    shown_bavg_expected = {shown_bavg_prev[63:32] + shown_ticks_prev, shown_bavg_prev[31:0]};
    if (rst_n && shown_run_prev && !disc_done) begin
      if (shown_step_prev) begin
        shown_steps++;
        if (disc_bias !== shown_bias_expected || stat_bavg !== shown_bavg_expected) begin
          errors++;
          $display("MISMATCH epoch %0d clock after a step of %0d: got %h %h, expected %h %h",
                   epoch, $signed(shown_ticks_prev), disc_bias, stat_bavg, shown_bias_expected,
                   shown_bavg_expected);
        end
      end else if (disc_bias !== shown_bias_prev || stat_bavg !== shown_bavg_prev) begin
        errors++;
        $display("MISMATCH epoch %0d disc_bias or stat_bavg changed without a step or disc_done",
                 epoch);
      end
    end
    shown_bias_prev  <= disc_bias;
    shown_bavg_prev  <= stat_bavg;
    shown_step_prev  <= rst_n && tstep_stb;
    shown_ticks_prev <= tstep_ticks;
    shown_run_prev   <= rst_n;
  end

  // events seen since the last solution
  int dac_events;
  logic [`MW_DAC_W-1:0] dac_event_word;
  int sat_events;
  int holdover_events;
  int preset_events;
  int done_events;

  always @(posedge clk) begin
    if (rst_n) begin
      if (m_dac_valid) begin
        dac_events++;
        dac_event_word = m_dac_word;
      end
      if (sat_evt) sat_events++;
      if (holdover_evt) holdover_events++;
      if (preset_evt) preset_events++;
      if (disc_done) done_events++;
    end
  end

  task automatic clear_events;
    dac_events = 0;
    sat_events = 0;
    holdover_events = 0;
    preset_events = 0;
    done_events = 0;
  endtask

  // closed-loop oscillator, in 2^-64 tick
  logic signed [127:0] osc_state;
  logic signed [127:0] osc_gain;
  logic signed [127:0] osc_double_state;
  logic signed [127:0] max_loop_error;
  logic signed [127:0] holdover_start;
  logic [`MW_DAC_W-1:0] osc_center;
  int loop_epochs = 0;
  logic loop_figure = 1'b0;
  logic holdover_figure = 1'b0;

  function automatic logic signed [127:0] abs128(input logic signed [127:0] value);
    return value < 0 ? -value : value;
  endfunction

  function automatic logic signed [63:0] measure(input logic signed [127:0] state,
                                                 input logic signed [63:0] noise);
    logic signed [127:0] rounded;
    if (state >= 0) rounded = (state + (128'sd1 <<< 31)) >>> 32;
    else rounded = -((-state + (128'sd1 <<< 31)) >>> 32);
    return rounded[63:0] + noise;
  endfunction

  // 2^-64 tick to ps, for the printed figures
  function automatic real state_ps(input logic signed [127:0] state);
    real value;
    value = $itor(state >>> 32) / 4294967296.0;
    return value * 12218.963831867;
  endfunction

  // clocked stimulus
  task automatic idle(input int clocks);
    repeat (clocks) @(negedge clk);
  endtask

  task automatic wait_done(output logic seen);
    int count;
    seen  = 1'b0;
    count = 0;
    while (done_events == 0 && count < WATCHDOG_CLOCKS) begin
      @(negedge clk);
      count++;
    end
    if (done_events != 0) seen = 1'b1;
    idle(EVENT_WINDOW);
    count = 0;
    while (!spi_idle && count < WATCHDOG_CLOCKS) begin
      @(negedge clk);
      count++;
    end
    idle(2);
  endtask

  task automatic run_solution(input logic valid, input logic [63:0] bias, input int edge_delay,
                              input logic step_arm, input logic [31:0] step);
    logic seen;
    sol_done  = 1'b1;
    sol_valid = valid;
    sol_bias  = bias;
    @(negedge clk);
    sol_done  = 1'b0;
    sol_valid = 1'b0;
    epoch++;
    if (edge_delay > 0) begin
      idle(edge_delay - 1);
      if (done_events != 0)
        $fatal(1, "line %0d: disc_done before the edge meant to meet the processing", line_number);
      edge_stb = 1'b1;
      tstep_stb = step_arm;
      tstep_ticks = step;
      @(negedge clk);
      edge_stb  = 1'b0;
      tstep_stb = 1'b0;
    end
    wait_done(seen);
    if (!seen) begin
      $display("MISMATCH line %0d epoch %0d no disc_done within %0d clocks", line_number, epoch,
               WATCHDOG_CLOCKS);
      $fatal(1, "TEST FAILED");
    end
  endtask

  logic [`MW_DAC_W-1:0] previous_word = '0;
  logic [`MW_DAC_W-1:0] last_word = '0;

  task automatic check_outputs(input string line);
    logic [127:0] field[17];
    int count;
    count = $sscanf(
        line,
        "X %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
        field[0],
        field[1],
        field[2],
        field[3],
        field[4],
        field[5],
        field[6],
        field[7],
        field[8],
        field[9],
        field[10],
        field[11],
        field[12],
        field[13],
        field[14],
        field[15],
        field[16]
    );
    if (count != 17) $fatal(1, "vector line %0d: expected 17 fields: %s", line_number, line);
    check("disc_done", done_events, 1);
    check("m_dac_valid", dac_events, field[0]);
    if (field[0] != 0) check("m_dac_word", dac_event_word, field[1]);
    check("disc_bias", disc_bias, field[2]);
    check("disc_rate", disc_rate, field[3]);
    check("holdover", holdover, field[4]);
    check("stat_integ", stat_integ, field[5]);
    check("stat_drift", stat_drift, field[6]);
    check("stat_bavg", stat_bavg, field[7]);
    check("stat_dac_word", stat_dac_word, field[8]);
    check("sat_hi", sat_hi, field[9]);
    check("sat_lo", sat_lo, field[10]);
    check("sat_evt", sat_events, field[11]);
    check("holdover_evt", holdover_events, field[12]);
    check("preset_evt", preset_events, field[13]);
    if (field[0] != 0) begin
      previous_word = last_word;
      last_word = dac_event_word;
    end
    if (field[0] != 0) begin
      check("carr_aid", carr_aid, field[14]);
      check("code_aid", code_aid, field[15]);
      check("code_aid_rem", code_aid_rem, field[16]);
    end
    clear_events();
  endtask

  task automatic apply_reset(input int clocks);
    rst_n = 1'b0;
    idle(clocks);
    clear_events();
    rst_n = 1'b1;
  endtask

  task automatic run_vectors(input string path);
    int file;
    string line;
    string op;
    logic [127:0] a, b, c, d, e, f, g, h, i, j;
    logic seen;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    while (!$feof(
        file
    )) begin
      line = "";
      void'($fgets(line, file));
      line_number++;
      if (line.len() < 1 || line.substr(0, 0) == "#" || line.substr(0, 0) == "\n") continue;
      op = line.substr(0, 0);
      case (op)
        "R": begin
          void'($sscanf(line, "R %h", a));
          apply_reset(a);
        end
        "W": begin
          void'($sscanf(line, "W %h", a));
          idle(a);
        end
        "C": begin
          void'($sscanf(line, "C %h %h %h %h %h %h", a, b, c, d, e, f));
          cfg_dac_center = a;
          cfg_dac_min = b;
          cfg_dac_max = c;
          cfg_aid_gain = d;
          cfg_aid_ref = e;
          cfg_hold_n = f;
        end
        "H": begin
          void'($sscanf(line, "H %h %h %h %h %h %h %h %h", a, b, c, d, e, f, g, h));
          shd_steer = a;
          shd_kp = b;
          shd_ki = c;
          shd_avg_shift = d;
          shd_rate_shift = e;
          shd_drift_shift = f;
          shd_preset = g;
          shd_preset_arm = h;
        end
        "E": begin
          // edge, with an optional step; the active period follows in the next clock
          void'($sscanf(line, "E %h %h %h", a, b, c));
          edge_stb = 1'b1;
          tstep_stb = a;
          tstep_ticks = b;
          @(negedge clk);
          edge_stb = 1'b0;
          tstep_stb = 1'b0;
          act_period_ms = c;
          if (a != 0) osc_state = osc_state + ($signed(b[31:0]) <<< 64);
          if (a != 0) osc_double_state = osc_double_state + ($signed(b[31:0]) <<< 64);
        end
        "B": begin
          // edge and solution in one clock
          void'($sscanf(line, "B %h %h %h %h", a, b, c, d));
          edge_stb = 1'b1;
          tstep_stb = a;
          tstep_ticks = b;
          sol_done = 1'b1;
          sol_valid = c;
          sol_bias = d;
          @(negedge clk);
          edge_stb  = 1'b0;
          tstep_stb = 1'b0;
          sol_done  = 1'b0;
          epoch++;
          wait_done(seen);
          if (!seen) $fatal(1, "epoch %0d: no disc_done", epoch);
        end
        "Y": begin
          // solution, and an edge with a step in the disc_done clock
          int count;
          void'($sscanf(line, "Y %h %h %h", a, b, c));
          sol_done  = 1'b1;
          sol_valid = a;
          sol_bias  = b;
          @(negedge clk);
          sol_done  = 1'b0;
          sol_valid = 1'b0;
          epoch++;
          count = 0;
          while (!disc_done && count < WATCHDOG_CLOCKS) begin
            @(negedge clk);
            count++;
          end
          if (!disc_done) $fatal(1, "epoch %0d: no disc_done", epoch);
          edge_stb = 1'b1;
          tstep_stb = 1'b1;
          tstep_ticks = c;
          @(negedge clk);
          edge_stb  = 1'b0;
          tstep_stb = 1'b0;
          wait_done(seen);
          if (!seen) $fatal(1, "epoch %0d: no disc_done", epoch);
        end
        "S": begin
          // solution, with an optional edge during its processing
          void'($sscanf(line, "S %h %h %h %h %h", a, b, c, d, e));
          run_solution(a, b, c, d, e);
        end
        "T": begin
          // solution cut by a reset after a number of clocks
          void'($sscanf(line, "T %h %h %h %h", a, b, c, d));
          sol_done  = 1'b1;
          sol_valid = a;
          sol_bias  = b;
          @(negedge clk);
          sol_done  = 1'b0;
          sol_valid = 1'b0;
          idle(c);
          apply_reset(d);
        end
        "O": begin
          // oscillator set-up: state, gain, double-precision state
          void'($sscanf(line, "O %h %h %h %h", a, b, c, d));
          osc_state = a;
          osc_gain = b;
          osc_double_state = c;
          osc_center = d;
          last_sent_word = d;
          max_loop_error = 0;
          loop_figure = 1'b1;
        end
        "L": begin
          // closed-loop epoch: the measurement comes from the testbench oscillator
          logic [63:0] bias;
          void'($sscanf(line, "L %h %h %h", a, b, c));
          // the transition offset of the solution is taken off the measured bias
          bias = measure(osc_state, b) - sol_toffs;
          check("closed_loop_bias", bias, c);
          run_solution(a, bias, 0, 1'b0, 0);
        end
        "N": begin
          // advance the oscillator by one period with the DAC word in force
          void'($sscanf(line, "N %h %h %h %h", a, b, c, d));
          osc_state = osc_state + $signed(a) + osc_gain * $signed({1'b0, c[15:0]}) *
              ($signed({1'b0, last_sent_word}) - $signed({1'b0, osc_center}));
          osc_double_state = b;
          loop_epochs++;
          if (abs128(osc_state - osc_double_state) > max_loop_error)
            max_loop_error = abs128(osc_state - osc_double_state);
        end
        "F": begin
          // figure: 1 loop error, 2 holdover start, 3 holdover end, 4 holdover movement
          void'($sscanf(line, "F %h %h", a, b));
          if (a == 1) begin
            checks++;
            $display("FIGURE loop: max |fixed - double| over %0d epochs = %.3f ns (target %.3f ns)",
                     loop_epochs, state_ps(max_loop_error) / 1000.0, $itor(b) / 1000.0);
            if (state_ps(max_loop_error) > $itor(b)) begin
              errors++;
              $display("MISMATCH loop figure above target");
            end
          end else if (a == 2) begin
            holdover_start = osc_state;
            loop_epochs = 0;
          end else if (a == 4) begin
            // time moved during a holdover, whatever the error at its entry
            checks++;
            $display("holdover: moved %.3f ns over %0d epochs (limit %.3f ns)", state_ps(
                     osc_state - holdover_start) / 1000.0, loop_epochs, $itor(b) / 1000.0);
            if (state_ps(abs128(osc_state - holdover_start)) > $itor(b)) begin
              errors++;
              $display("MISMATCH holdover moved beyond the limit");
            end
          end else begin
            checks++;
            $display(
                "FIGURE holdover: time error after %0d epochs = %.3f ns, moved %.3f ns (target %.3f ns)",
                loop_epochs, state_ps(osc_state) / 1000.0, state_ps(osc_state - holdover_start
                ) / 1000.0, $itor(b) / 1000.0);
            if (state_ps(abs128(osc_state)) > $itor(b)) begin
              errors++;
              $display("MISMATCH holdover figure above target");
            end
          end
        end
        "X": check_outputs(line);
        "Z": begin
          // transition offset of the solution, held like the other solution ports
          void'($sscanf(line, "Z %h", a));
          sol_toffs = a;
        end
        "J": begin
          // phase disturbance of the oscillator
          void'($sscanf(line, "J %h %h", a, b));
          osc_state = osc_state + $signed(a);
          osc_double_state = osc_double_state + $signed(b);
        end
        "K": begin
          // step of the DAC word between the last two words within a limit
          logic signed [31:0] difference;
          void'($sscanf(line, "K %h", a));
          difference = $signed({12'd0, last_word}) - $signed({12'd0, previous_word});
          if (difference < 0) difference = -difference;
          checks++;
          if (difference > $signed(a[31:0])) begin
            errors++;
            $display("MISMATCH line %0d epoch %0d DAC word stepped by %0d, limit %0d", line_number,
                     epoch, difference, a[31:0]);
          end
        end
        "Q": begin
          // integrator within the DAC limits
          logic signed [63:0] integ;
          void'($sscanf(line, "Q %h %h", a, b));
          integ = $signed(stat_integ);
          checks++;
          if (integ > $signed(a[63:0]) || integ < $signed(b[63:0])) begin
            errors++;
            $display("MISMATCH line %0d epoch %0d integrator %h outside %h..%h", line_number,
                     epoch, stat_integ, b[63:0], a[63:0]);
          end
        end
        "P": begin
          void'($sscanf(line, "P %h", a));
          spi_half = a;
        end
        default: $fatal(1, "vector line %0d: unknown %s", line_number, line);
      endcase
    end
    $fclose(file);
  endtask

  // watchdog over the whole run
  longint clocks = 0;
  longint clock_limit = 64'd400000000;
  always @(posedge clk) begin
    clocks++;
    if (clocks > clock_limit)
      $fatal(1, "watchdog: %0d clocks without the end of the vectors", clocks);
  end

  initial begin
    string out;
    rst_n = 1'b0;
    edge_stb = 1'b0;
    tstep_stb = 1'b0;
    tstep_ticks = '0;
    act_period_ms = `MW_RST_PERIOD;
    sol_done = 1'b0;
    sol_valid = 1'b0;
    sol_bias = '0;
    sol_toffs = '0;
    shd_steer = `MW_STEER_NORMAL;
    shd_kp = '0;
    shd_ki = '0;
    shd_avg_shift = '0;
    shd_rate_shift = '0;
    shd_drift_shift = '0;
    shd_preset = '0;
    shd_preset_arm = 1'b0;
    cfg_dac_center = `MW_RST_DAC_CENTER;
    cfg_dac_min = `MW_RST_DAC_MIN;
    cfg_dac_max = `MW_RST_DAC_MAX;
    cfg_aid_gain = '0;
    cfg_aid_ref = `MW_RST_AID_REF;
    cfg_hold_n = `MW_RST_HOLD_N;
    clear_events();
    if (!$value$plusargs("out=%s", out)) $fatal(1, "no +out=DIR");
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "discipline";
    if ($test$plusargs("limit")) void'($value$plusargs("limit=%d", clock_limit));
    run_vectors({out, "/", scenario, ".vec"});
    idle(EVENT_WINDOW);
    checks += shown_steps;
    $display("%0d epochs, %0d checks, %0d mismatches, %0d steps seen at the ports", epoch, checks,
             errors, shown_steps);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED");
    $finish;
  end

endmodule
