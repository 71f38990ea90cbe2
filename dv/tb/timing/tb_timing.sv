`include "mw_defs.vh"

module tb_timing;

  localparam longint WATCHDOG = 400_000_000;

  // stimulus kinds
  localparam int ST_RESET = 1;
  localparam int ST_SAMPLES = 2;
  localparam int ST_RUN = 3;
  localparam int ST_SHADOW = 4;
  localparam int ST_DISC = 5;
  localparam int ST_END = 9;

  // expected event kinds
  localparam int EV_EPOCH = 1;
  localparam int EV_CADENCE = 2;
  localparam int EV_RUN_ERR = 3;
  localparam int EV_RUNNING = 4;
  localparam int EV_TARGET = 5;
  localparam int EV_POST = 6;
  localparam int EV_EDGE = 7;
  localparam int EV_STEP = 8;
  localparam int EV_PPS = 9;
  localparam int EV_ACTIVE = 10;
  localparam int EV_DROP = 11;
  localparam int KINDS = 12;

  localparam int SAMPLE_SPACING = 5;
  localparam longint TICKS_PER_MS = 81840;

  localparam int CLOCK_PERIOD = 10;

  logic clk = 0;
  always #(CLOCK_PERIOD / 2) clk = ~clk;

  logic rst_n = 0;

  // time base inputs
  logic                        sample_valid = 0;
  logic [                 1:0] sample_data = 0;
  logic                        run_req = 0;
  logic [      `MW_TICK_W-1:0] start_tick = 0;
  logic [ `MW_PERIOD_MS_W-1:0] shd_period_ms = 10;
  logic [        `MW_PS_W-1:0] shd_cable_ps = 0;
  logic [        `MW_PS_W-1:0] shd_user_ps = 0;
  logic [     `MW_WIDTH_W-1:0] shd_width = 8184;
  logic [      `MW_STEP_W-1:0] shd_step = 0;
  logic                        shd_step_arm = 0;
  logic                        disc_done = 0;
  logic [      `MW_BIAS_W-1:0] disc_bias = 0;
  logic [      `MW_RATE_W-1:0] disc_rate = 0;
  logic                        disc_holdover = 0;

  // time base outputs
  wire                         smp_valid;
  wire  [                 1:0] smp_data;
  wire  [      `MW_TICK_W-1:0] tick;
  wire                         cadence_evt;
  wire                         running;
  wire                         run_err_evt;
  wire                         step_evt;
  wire  [ `MW_PERIOD_MS_W-1:0] act_period_ms;
  wire  [     `MW_WIDTH_W-1:0] act_width;
  wire                         epoch_stb;
  wire                         epoch_empty;
  wire  [                31:0] epoch_count;
  wire                         target_valid;
  wire  [      `MW_TICK_W-1:0] target_tick;
  wire  [     `MW_TFRAC_W-1:0] target_frac;
  wire                         clamp_evt;
  wire                         drop_evt;
  wire                         tstep_stb;
  wire  [      `MW_STEP_W-1:0] tstep_ticks;

  // pps outputs
  wire                         pps;
  wire                         edge_stb;
  wire                         corr_evt;
  wire  [   `MW_CORR_PS_W-1:0] corr_ps;
  wire  [      `MW_TICK_W-1:0] edge_tick;
  wire                         late_evt;
  wire  [                31:0] pps_count;

  // spi
  logic [   `MW_SPI_DIV_W-1:0] cfg_div = 2;
  logic [   `MW_SPI_CMD_W-1:0] cfg_cmd = 1;
  logic                        dac_valid = 0;
  logic [       `MW_DAC_W-1:0] dac_word = 0;
  wire                         spi_sclk;
  wire                         spi_mosi;
  wire                         spi_cs_n;
  wire                         frame_start;
  wire  [       `MW_DAC_W-1:0] frame_word;
  wire                         frame_done;
  wire                         spi_busy;

  mw_timebase u_timebase (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_sample_valid(sample_valid),
      .s_sample_data (sample_data),
      .smp_valid     (smp_valid),
      .smp_data      (smp_data),
      .tick          (tick),
      .cadence_evt   (cadence_evt),
      .run_req       (run_req),
      .start_tick    (start_tick),
      .running       (running),
      .run_err_evt   (run_err_evt),
      .shd_period_ms (shd_period_ms),
      .shd_cable_ps  (shd_cable_ps),
      .shd_user_ps   (shd_user_ps),
      .shd_width     (shd_width),
      .shd_step      (shd_step),
      .shd_step_arm  (shd_step_arm),
      .step_evt      (step_evt),
      .act_period_ms (act_period_ms),
      .act_width     (act_width),
      .epoch_stb     (epoch_stb),
      .epoch_empty   (epoch_empty),
      .epoch_count   (epoch_count),
      .disc_done     (disc_done),
      .disc_bias     (disc_bias),
      .disc_rate     (disc_rate),
      .disc_holdover (disc_holdover),
      .edge_stb      (edge_stb),
      .m_target_valid(target_valid),
      .m_target_tick (target_tick),
      .m_target_frac (target_frac),
      .clamp_evt     (clamp_evt),
      .drop_evt      (drop_evt),
      .tstep_stb     (tstep_stb),
      .tstep_ticks   (tstep_ticks)
  );

  mw_pps u_pps (
      .clk           (clk),
      .rst_n         (rst_n),
      .tick          (tick),
      .s_target_valid(target_valid),
      .s_target_tick (target_tick),
      .s_target_frac (target_frac),
      .act_width     (act_width),
      .act_period_ms (act_period_ms),
      .pps           (pps),
      .edge_stb      (edge_stb),
      .corr_evt      (corr_evt),
      .corr_ps       (corr_ps),
      .edge_tick     (edge_tick),
      .late_evt      (late_evt),
      .pps_count     (pps_count)
  );

  mw_dac_spi u_spi (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg_div    (cfg_div),
      .cfg_cmd    (cfg_cmd),
      .s_dac_valid(dac_valid),
      .s_dac_word (dac_word),
      .m_spi_sclk (spi_sclk),
      .m_spi_mosi (spi_mosi),
      .m_spi_cs_n (spi_cs_n),
      .frame_start(frame_start),
      .frame_word (frame_word),
      .frame_done (frame_done),
      .busy       (spi_busy)
  );

  int checks = 0;
  int errors = 0;
  longint clock = 0;

  task automatic fail(input string what);
    errors++;
    if (errors <= 40) $display("ERROR: clock %0d: %s", clock, what);
  endtask

  // the message is formatted only when the check fails
`define CHECK(ok, what) \
  begin \
    checks++; \
    if (!(ok)) fail(what); \
  end

  string test_name;
  string out_dir;

  // stimulus

  typedef struct {
    longint clock;
    int kind;
    logic [63:0] value[4];
  } stimulus_t;

  stimulus_t stimulus[$];

  typedef struct {
    longint clock;
    logic [63:0] value[6];
  } event_t;

  event_t expected[KINDS][$];

  task automatic read_files();
    int file;
    logic [63:0] word[8];
    file = $fopen({out_dir, "/", test_name, ".stim"}, "r");
    if (file == 0) $fatal(1, "cannot open %s/%s.stim", out_dir, test_name);
    while ($fscanf(file, "%h %h %h %h %h %h\n", word[0], word[1], word[2], word[3], word[4],
                   word[5]) == 6) begin
      stimulus_t item;
      item.clock = word[0];
      item.kind = word[1];
      for (int i = 0; i < 4; i++) item.value[i] = word[2+i];
      stimulus.push_back(item);
    end
    $fclose(file);
    file = $fopen({out_dir, "/", test_name, ".exp"}, "r");
    if (file == 0) $fatal(1, "cannot open %s/%s.exp", out_dir, test_name);
    while ($fscanf(file, "%h %h %h %h %h %h %h %h\n", word[0], word[1], word[2], word[3], word[4],
                   word[5], word[6], word[7]) == 8) begin
      event_t item;
      item.clock = word[0];
      for (int i = 0; i < 6; i++) item.value[i] = word[2+i];
      if (word[1] >= KINDS || word[1] == 0) $fatal(1, "bad event kind %0d", word[1]);
      expected[word[1]].push_back(item);
    end
    $fclose(file);
    if (stimulus.size() == 0) $fatal(1, "empty stimulus");
  endtask

  // clock index: clock n lies between rising edges n + 1 and n + 2
  longint rising = 0;
  always @(posedge clk) rising <= rising + 1;

  // sample source: segments of samples five clocks apart
  longint reset_until = -1;
  longint segment_start = -1;
  longint segment_end = -1;
  int sample_phase = 0;
  bit timing_mode = 0;
  always @(negedge clk) if (timing_mode) begin
    clock = rising - 1;
    sample_valid = 0;
    if (clock == segment_start) sample_phase = 0;
    if (clock >= segment_start && clock <= segment_end) begin
      if (sample_phase == 0) begin
        sample_valid = 1;
        sample_data = $urandom;
      end
      sample_phase = sample_phase == SAMPLE_SPACING - 1 ? 0 : sample_phase + 1;
    end
    rst_n = clock > reset_until;
  end

  // expected state followed clock by clock
  logic [`MW_TICK_W-1:0] expected_tick = 0;
  logic expected_pps = 0;
  logic expected_running = 0;
  logic [`MW_PERIOD_MS_W-1:0] expected_period = 1000;
  logic [`MW_WIDTH_W-1:0] expected_width = 8184;
  bit on_boundary;
  bit checking = 0;
  longint count_check_epoch = -1;
  longint count_check_pps = -1;
  longint next_level = -1;
  longint next_strobe = -1;
  longint next_step = -1;
  longint clock_checks = 0;

  // the posting that the next edge belongs to
  longint post_clock = -1;
  logic [`MW_TICK_W-1:0] post_edge;
  bit post_late;
  int postings = 0;
  int edges = 0;

  string kind_names[KINDS] = '{
      "", "epoch", "cadence", "run_err", "running", "target", "posting", "edge", "step", "pps",
      "active", "drop"
  };

  function automatic longint head(input int kind);
    return expected[kind].size() != 0 ? expected[kind][0].clock : -1;
  endfunction

  function automatic bit level_kind(input int kind);
    return kind == EV_PPS || kind == EV_ACTIVE || kind == EV_RUNNING;
  endfunction

  // earliest expected strobe and level change
  task automatic update_heads();
    next_level = -1;
    next_strobe = -1;
    for (int kind = 1; kind < KINDS; kind++) begin
      longint clock_of;
      clock_of = head(kind);
      if (clock_of < 0) continue;
      if (level_kind(kind)) begin
        if (next_level < 0 || clock_of < next_level) next_level = clock_of;
      end else if (next_strobe < 0 || clock_of < next_strobe) begin
        next_strobe = clock_of;
      end
    end
    next_step = head(EV_STEP);
  endtask

  // an observed strobe against the next expected event of its kind
  task automatic observe(input int kind, input logic [63:0] value[6], input int count);
    event_t item;
    if (expected[kind].size() == 0) begin
      `CHECK(0, $sformatf("unexpected %s", kind_names[kind]));
      return;
    end
    item = expected[kind].pop_front();
    `CHECK(item.clock == clock, $sformatf("%s in clock %0d, expected in clock %0d", kind_names[kind],
                                         clock, item.clock));
    for (int i = 0; i < count; i++) begin
      `CHECK(value[i] === item.value[i], $sformatf(
            "%s value %0d: 0x%0h, expected 0x%0h", kind_names[kind], i, value[i], item.value[i]));
    end
  endtask

  // exact residual: target minus edge in real ps, from the exact target
  task automatic check_exact(input event_t item);
    logic signed [191:0] residual;
    logic signed [191:0] milli_ps;
    logic signed [191:0] corr_milli;
    logic signed [191:0] difference;
    logic signed [191:0] frac;
    logic signed [191:0] scale;
    logic signed [191:0] ticks_per_unit;
    longint whole_minus_edge;
    scale = 64'd12_500_000_000;
    ticks_per_unit = 1023;
    frac = {128'b0, item.value[4]};
    whole_minus_edge = longint'(item.value[3] - {16'b0, edge_tick});
    whole_minus_edge = (whole_minus_edge <<< 16) >>> 16;
    residual = whole_minus_edge;
    residual = (residual <<< 64) + frac;
    milli_ps = (residual * scale) / ticks_per_unit;
    milli_ps = milli_ps >>> 64;
    corr_milli = $signed(corr_ps);
    corr_milli = corr_milli * 1000;
    difference = corr_milli - milli_ps;
    `CHECK(difference <= 1000 && difference >= -1000, $sformatf(
          "correction %0d ps, exact residual %0d milli-ps", $signed(corr_ps), milli_ps));
    // the edge is the tick nearest the exact target
    `CHECK(residual <= (192'(1) <<< 63) + (192'(1) <<< 20) &&
          residual >= -((192'(1) <<< 63) + (192'(1) <<< 20)),
          $sformatf("edge %0d is not the tick nearest the exact target", edge_tick));
    if (on_boundary) begin
      `CHECK(edge_tick === item.value[5][`MW_TICK_W-1:0], $sformatf(
            "edge %0d, true boundary %0d", edge_tick, item.value[5]));
    end
  endtask

  task automatic check_strobes();
    logic [63:0] value[6];
    if (epoch_stb === 1'b1) begin
      if (expected[EV_EPOCH].size() != 0) begin
        count_check_epoch = expected[EV_EPOCH][0].value[1];
        `CHECK(epoch_empty === expected[EV_EPOCH][0].value[2][0], $sformatf(
              "epoch_empty %b, expected %0d", epoch_empty, expected[EV_EPOCH][0].value[2]));
      end
      value[0] = tick;
      observe(EV_EPOCH, value, 1);
    end else begin
      `CHECK(epoch_empty !== 1'b1, "epoch_empty without epoch_stb");
    end
    if (cadence_evt === 1'b1) observe(EV_CADENCE, value, 0);
    if (run_err_evt === 1'b1) observe(EV_RUN_ERR, value, 0);
    if (drop_evt === 1'b1) observe(EV_DROP, value, 0);
    if (target_valid === 1'b1) begin
      value[0] = target_tick;
      value[1] = target_frac;
      value[2] = clamp_evt;
      observe(EV_TARGET, value, 3);
    end else begin
      `CHECK(clamp_evt !== 1'b1, "clamp_evt without a target");
    end
    if (corr_evt === 1'b1) begin
      event_t item;
      if (expected[EV_POST].size() != 0) item = expected[EV_POST][0];
      value[0] = corr_ps;
      value[1] = edge_tick;
      value[2] = late_evt;
      observe(EV_POST, value, 3);
      if (item.clock == clock) check_exact(item);
      `CHECK(post_clock < 0, "posting while an edge is outstanding");
      post_clock = clock;
      post_edge = edge_tick;
      post_late = late_evt;
      postings++;
    end else begin
      `CHECK(late_evt !== 1'b1, "late_evt without a posting");
    end
    if (edge_stb === 1'b1) begin
      if (expected[EV_EDGE].size() != 0) count_check_pps = expected[EV_EDGE][0].value[1];
      value[0] = tick;
      observe(EV_EDGE, value, 1);
      // one edge per posting, on its tick, at least 1 ms after it unless late
      `CHECK(post_clock >= 0, "edge without a posting");
      `CHECK(tick === post_edge, $sformatf("edge at tick %0d, posted %0d", tick, post_edge));
      if (!post_late) begin
        `CHECK(clock - post_clock >= TICKS_PER_MS, $sformatf(
              "posted only %0d clocks before the edge", clock - post_clock));
      end
      post_clock = -1;
      edges++;
    end
    `CHECK(step_evt === tstep_stb, "step_evt differs from tstep_stb");
    if (tstep_stb === 1'b1) begin
      value[0] = tstep_ticks;
      observe(EV_STEP, value, 1);
    end
  endtask

  // expected strobes that did not come
  task automatic check_missing();
    for (int kind = 1; kind < KINDS; kind++) begin
      while (!level_kind(kind) && head(kind) >= 0 && head(kind) <= clock) begin
        `CHECK(0, $sformatf("missing %s of clock %0d", kind_names[kind], head(kind)));
        void'(expected[kind].pop_front());
      end
    end
  endtask

  task automatic apply_levels();
    while (head(EV_PPS) == clock) begin
      expected_pps = expected[EV_PPS][0].value[0][0];
      void'(expected[EV_PPS].pop_front());
    end
    while (head(EV_ACTIVE) == clock) begin
      expected_period = expected[EV_ACTIVE][0].value[0];
      expected_width = expected[EV_ACTIVE][0].value[1];
      void'(expected[EV_ACTIVE].pop_front());
    end
    while (head(EV_RUNNING) == clock) begin
      expected_running = 1;
      void'(expected[EV_RUNNING].pop_front());
    end
  endtask

  // every clock: levels, counters after their strobe, and the strobes when any is high
  always @(posedge clk) begin
    if (checking) begin
      bit any_strobe;
      bit step;
      logic [31:0] step_ticks;
      step = clock == next_step;
      if (step) step_ticks = expected[EV_STEP][0].value[0][31:0];
      if (clock <= reset_until) begin
        expected_running = 0;
        post_clock = -1;
      end
      if (clock == next_level) apply_levels();
      clock_checks++;
      checks += 2;
      if (clock > reset_until && (tick !== expected_tick || running !== expected_running ||
                                  act_period_ms !== expected_period ||
                                  act_width !== expected_width)) begin
        `CHECK(tick === expected_tick, $sformatf("tick %0d, expected %0d", tick, expected_tick));
        `CHECK(running === expected_running, $sformatf("running %b", running));
        `CHECK(act_period_ms === expected_period && act_width === expected_width, $sformatf(
              "active period %0d width %0d, expected %0d and %0d", act_period_ms, act_width,
              expected_period, expected_width));
      end
      if (pps !== expected_pps) `CHECK(0, $sformatf("pps %b, expected %b", pps, expected_pps));

      // counters are compared in the clock after their strobe
      if (count_check_epoch >= 0) begin
        `CHECK(epoch_count === 32'(count_check_epoch), $sformatf(
              "epoch_count %0d after the strobe, expected %0d", epoch_count, count_check_epoch));
        count_check_epoch = -1;
      end
      if (count_check_pps >= 0) begin
        `CHECK(pps_count === 32'(count_check_pps), $sformatf(
              "pps_count %0d after the edge, expected %0d", pps_count, count_check_pps));
        count_check_pps = -1;
      end

      any_strobe = epoch_stb !== 1'b0 || epoch_empty !== 1'b0 || drop_evt !== 1'b0 ||
          cadence_evt !== 1'b0 || run_err_evt !== 1'b0 ||
          target_valid !== 1'b0 || clamp_evt !== 1'b0 || corr_evt !== 1'b0 ||
          late_evt !== 1'b0 || edge_stb !== 1'b0 || tstep_stb !== 1'b0 || step_evt !== 1'b0;
      if (any_strobe && clock > reset_until) check_strobes();
      else if (any_strobe) `CHECK(0, "strobe in reset");
      if (any_strobe || clock == next_strobe || clock == next_level) begin
        check_missing();
        update_heads();
      end

      // tick of the next clock
      if (clock <= reset_until) expected_tick = 0;
      else if (step) expected_tick = expected_tick + 1 + {{16{step_ticks[31]}}, step_ticks};
      else expected_tick = expected_tick + 1;
    end
  end

  task automatic apply_stimulus();
    while (stimulus.size() != 0 && stimulus[0].clock == clock) begin
      stimulus_t item;
      item = stimulus.pop_front();
      case (item.kind)
        ST_RESET: begin
          reset_until = clock + item.value[0] - 1;
          rst_n = 0;
        end
        ST_SAMPLES: begin
          segment_start = item.value[0];
          segment_end = item.value[1];
          if (clock == segment_start) begin
            sample_valid = 1;
            sample_phase = 1;
          end
        end
        ST_RUN: begin
          run_req = 1;
          start_tick = item.value[0];
        end
        ST_SHADOW:
        case (item.value[0])
          0: shd_period_ms = item.value[1];
          1: shd_cable_ps = item.value[1];
          2: shd_user_ps = item.value[1];
          3: shd_width = item.value[1];
          4: shd_step = item.value[1];
          5: shd_step_arm = item.value[1][0];
          default: $fatal(1, "bad shadow field %0d", item.value[0]);
        endcase
        ST_DISC: begin
          disc_done = 1;
          disc_bias = item.value[0];
          disc_rate = item.value[1];
          disc_holdover = item.value[2][0];
        end
        ST_END: ;
        default: $fatal(1, "bad stimulus kind %0d", item.kind);
      endcase
    end
  endtask

  // stimulus, driven on the falling edge of its clock
  task automatic run_timing();
    longint end_clock;
    read_files();
    end_clock = stimulus[$].clock;
    if (stimulus[$].kind != ST_END) $fatal(1, "stimulus has no end");
    update_heads();
    timing_mode = 1;
    @(negedge clk);
    #1;
    checking = 1;
    while (stimulus.size() != 0) begin
      longint next_clock;
      next_clock = stimulus[0].clock;
      if (run_req || disc_done) begin
        @(negedge clk);
        #1;
        run_req = 0;
        disc_done = 0;
      end
      // one timed wait to the falling edge of the next stimulus clock
      if (next_clock > clock) #(CLOCK_PERIOD * (next_clock - clock));
      if (clock != next_clock) $fatal(1, "stimulus of clock %0d applied in clock %0d", next_clock,
                                      clock);
      apply_stimulus();
    end
    @(posedge clk);
    #1;
    checking = 0;
    `CHECK(clock_checks == end_clock + 1, $sformatf("%0d clocks checked", clock_checks));
    for (int kind = 1; kind < KINDS; kind++) begin
      `CHECK(expected[kind].size() == 0, $sformatf(
            "%0d %s events left over", expected[kind].size(), kind_names[kind]));
    end
    $display("%s: %0d clocks, %0d postings, %0d edges", test_name, end_clock, postings, edges);
  endtask

  // scenario classes of a randomized test, each reached at least once where required
  task automatic check_classes();
    int file;
    string name;
    int count;
    int required;
    int listed = 0;
    file = $fopen({out_dir, "/", test_name, ".classes"}, "r");
    if (file == 0) $fatal(1, "cannot open %s/%s.classes", out_dir, test_name);
    while ($fscanf(file, "%s %d %d\n", name, count, required) == 3) begin
      listed++;
      $display("%s: %s reached %0d times", test_name, name, count);
      if (required != 0) `CHECK(count > 0, $sformatf("%s never reached", name));
    end
    $fclose(file);
    `CHECK(listed > 0, "no scenario class listed");
  endtask

  // DAC SPI master against its clock trace
  task automatic run_spi();
    int file;
    logic [31:0] field[13];
    int frames = 0;
    logic previous_rst_n = 0;
    file = $fopen({out_dir, "/spi.trace"}, "r");
    if (file == 0) $fatal(1, "cannot open %s/spi.trace", out_dir);
    while ($fscanf(file, "%h %h %h %h %h %h %h %h %h %h %h %h %h\n", field[0], field[1], field[2],
                   field[3], field[4], field[5], field[6], field[7], field[8], field[9],
                   field[10], field[11], field[12]) == 13) begin
      @(negedge clk);
      rst_n = field[0][0];
      dac_valid = field[1][0];
      dac_word = field[2];
      cfg_div = field[3];
      cfg_cmd = field[4];
      @(posedge clk);
      // registered outputs show the reset values from the clock after the first reset clock
      if (rst_n || !previous_rst_n) begin
        `CHECK(spi_sclk === field[5][0] && spi_mosi === field[6][0] && spi_cs_n === field[7][0],
              $sformatf("sclk %b mosi %b cs_n %b, expected %0d %0d %0d", spi_sclk, spi_mosi,
                        spi_cs_n, field[5], field[6], field[7]));
        `CHECK(frame_start === field[8][0], $sformatf("frame_start %b", frame_start));
        if (field[10][0] && rst_n) begin
          `CHECK(frame_word === field[9][19:0], $sformatf("frame_word 0x%05h, expected 0x%05h",
                                                          frame_word, field[9]));
        end
        `CHECK(frame_done === field[11][0], $sformatf("frame_done %b", frame_done));
        `CHECK(spi_busy === field[12][0], $sformatf("busy %b, expected %0d", spi_busy, field[12]));
      end
      previous_rst_n = rst_n;
      if (frame_done === 1'b1) frames++;
      clock++;
    end
    $fclose(file);
    $display("spi: %0d clocks, %0d frames", clock, frames);
    if (frames == 0) $fatal(1, "no frame in the trace");
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test= given");
    if (!$value$plusargs("out=%s", out_dir)) $fatal(1, "no +out= given");
    on_boundary = $test$plusargs("on_boundary");
    if (test_name == "spi") run_spi();
    else run_timing();
    if ($test$plusargs("classes")) check_classes();
    $display("%s: %0d checks, %0d errors", test_name, checks, errors);
    if (checks == 0 || errors != 0) $fatal(1, "%0d errors in %0d checks", errors, checks);
    $display("TEST PASSED");
    $finish;
  end

  // cycle watchdog
  longint cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) $fatal(1, "watchdog: %0d clocks", WATCHDOG);
  end

endmodule

`undef CHECK
