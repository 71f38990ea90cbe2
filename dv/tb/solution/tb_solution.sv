`include "mw_defs.vh"

module tb_solution;

  localparam WATCHDOG_CLOCKS = 20000;

  logic clk = 0;
  always #5 clk = ~clk;

  logic rst_n;

  // unit inputs
  logic edge_stb;
  logic tstep_stb;
  logic [`MW_STEP_W-1:0] tstep_ticks;
  logic latch_done;
  logic [`MW_TICK_W-1:0] meas_tick;
  logic m_meas_valid;
  logic [`MW_GEN_W-1:0] m_meas_gen;
  logic [`MW_CHIP_W-1:0] m_meas_chip;
  logic [`MW_NCO_W-1:0] m_meas_frac;
  logic [`MW_TICK_W-1:0] m_meas_tx_tick;
  logic [`MW_CARR_CYC_W-1:0] m_meas_carr_cyc;
  logic [`MW_NCO_W-1:0] m_meas_carr_phase;
  logic m_meas_txc;
  logic [`MW_NCH-1:0] ch_enable;
  logic [`MW_NCH-1:0] ch_lock;
  logic [`MW_NCH*`MW_GEN_W-1:0] ch_gen;
  logic [`MW_NCH*`MW_WEIGHT_W-1:0] ch_weight;
  logic shd_single;
  logic [`MW_CH_W-1:0] shd_single_ch;
  logic [`MW_THRESH_W-1:0] cfg_median_thresh;
  logic [`MW_THRESH_W-1:0] cfg_slew_limit;
  logic holdover;
  logic s_pred_wr;
  logic [`MW_CH_W-1:0] s_pred_ch;
  logic [`MW_PRED_FIELD_W-1:0] s_pred_field;
  logic [31:0] s_pred_wdata;
  logic s_pred_commit;
  logic [`MW_CH_W-1:0] s_pred_commit_ch;
  logic [`MW_CH_W-1:0] s_pred_rd_ch;
  logic [`MW_PRED_FIELD_W-1:0] s_pred_rd_field;
  logic [`MW_CH_W-1:0] res_rd_ch;

  // unit outputs
  wire [`MW_CH_W-1:0] m_meas_sel;
  wire [31:0] s_pred_rdata;
  wire [`MW_NCH-1:0] pred_committed;
  wire sol_done;
  wire sol_valid;
  wire [`MW_BIAS_W-1:0] sol_bias;
  wire [`MW_BIAS_W-1:0] sol_raw_bias;
  wire [`MW_BIAS_W-1:0] sol_toffs;
  wire [`MW_NCH-1:0] sol_used;
  wire [`MW_CH_W-1:0] sol_count;
  wire [`MW_TICK_W-1:0] sol_tick;
  wire [`MW_BIAS_W-1:0] res_rd_data;
  wire [2:0] res_rd_status;

  mw_time_solution u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .edge_stb         (edge_stb),
      .tstep_stb        (tstep_stb),
      .tstep_ticks      (tstep_ticks),
      .latch_done       (latch_done),
      .meas_tick        (meas_tick),
      .m_meas_sel       (m_meas_sel),
      .m_meas_valid     (m_meas_valid),
      .m_meas_gen       (m_meas_gen),
      .m_meas_chip      (m_meas_chip),
      .m_meas_frac      (m_meas_frac),
      .m_meas_tx_tick   (m_meas_tx_tick),
      .m_meas_carr_cyc  (m_meas_carr_cyc),
      .m_meas_carr_phase(m_meas_carr_phase),
      .m_meas_txc       (m_meas_txc),
      .ch_enable        (ch_enable),
      .ch_lock          (ch_lock),
      .ch_gen           (ch_gen),
      .ch_weight        (ch_weight),
      .shd_single       (shd_single),
      .shd_single_ch    (shd_single_ch),
      .cfg_median_thresh(cfg_median_thresh),
      .cfg_slew_limit   (cfg_slew_limit),
      .holdover         (holdover),
      .s_pred_wr        (s_pred_wr),
      .s_pred_ch        (s_pred_ch),
      .s_pred_field     (s_pred_field),
      .s_pred_wdata     (s_pred_wdata),
      .s_pred_commit    (s_pred_commit),
      .s_pred_commit_ch (s_pred_commit_ch),
      .s_pred_rd_ch     (s_pred_rd_ch),
      .s_pred_rd_field  (s_pred_rd_field),
      .s_pred_rdata     (s_pred_rdata),
      .pred_committed   (pred_committed),
      .sol_done         (sol_done),
      .sol_valid        (sol_valid),
      .sol_bias         (sol_bias),
      .sol_raw_bias     (sol_raw_bias),
      .sol_toffs        (sol_toffs),
      .sol_used         (sol_used),
      .sol_count        (sol_count),
      .sol_tick         (sol_tick),
      .res_rd_ch        (res_rd_ch),
      .res_rd_data      (res_rd_data),
      .res_rd_status    (res_rd_status)
  );

  // tracking bank latch and its registered read mux
  logic latch_valid[`MW_NCH];
  logic [`MW_GEN_W-1:0] latch_gen[`MW_NCH];
  logic [`MW_CHIP_W-1:0] latch_chip[`MW_NCH];
  logic [`MW_NCO_W-1:0] latch_frac[`MW_NCH];
  logic [`MW_TICK_W-1:0] latch_tx_tick[`MW_NCH];
  logic [`MW_CARR_CYC_W-1:0] latch_carr_cyc[`MW_NCH];
  logic [`MW_NCO_W-1:0] latch_carr_phase[`MW_NCH];
  logic latch_txc[`MW_NCH];

  always @(posedge clk) begin
    if (m_meas_sel < `MW_NCH) begin
      m_meas_valid      <= latch_valid[m_meas_sel];
      m_meas_gen        <= latch_gen[m_meas_sel];
      m_meas_chip       <= latch_chip[m_meas_sel];
      m_meas_frac       <= latch_frac[m_meas_sel];
      m_meas_tx_tick    <= latch_tx_tick[m_meas_sel];
      m_meas_carr_cyc   <= latch_carr_cyc[m_meas_sel];
      m_meas_carr_phase <= latch_carr_phase[m_meas_sel];
      m_meas_txc        <= latch_txc[m_meas_sel];
    end else begin
      m_meas_valid      <= 1'b0;
      m_meas_gen        <= 'x;
      m_meas_chip       <= 'x;
      m_meas_frac       <= 'x;
      m_meas_tx_tick    <= 'x;
      m_meas_carr_cyc   <= 'x;
      m_meas_carr_phase <= 'x;
      m_meas_txc        <= 1'b0;
    end
  end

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

  logic [`MW_BIAS_W-1:0] previous_bias = '0;
  logic [`MW_BIAS_W-1:0] last_bias = '0;

  // solutions seen, captured in the sol_done clock
  int done_events = 0;
  logic solve_open = 1'b0;
  logic cap_valid;
  logic [`MW_BIAS_W-1:0] cap_bias;
  logic [`MW_BIAS_W-1:0] cap_raw_bias;
  logic [`MW_BIAS_W-1:0] cap_toffs;
  logic [`MW_NCH-1:0] cap_used;
  logic [`MW_CH_W-1:0] cap_count;
  logic [`MW_TICK_W-1:0] cap_tick;

  always @(posedge clk) begin
    if (rst_n && sol_done) begin
      done_events++;
      cap_valid    = sol_valid;
      cap_bias     = sol_bias;
      cap_raw_bias = sol_raw_bias;
      cap_toffs    = sol_toffs;
      cap_used     = sol_used;
      cap_count    = sol_count;
      cap_tick     = sol_tick;
    end
  end

  task automatic idle(input int clocks);
    repeat (clocks) @(negedge clk);
  endtask

  task automatic wait_solution;
    int count;
    count = 0;
    while (done_events == 0 && count < WATCHDOG_CLOCKS) begin
      @(negedge clk);
      count++;
    end
    if (done_events == 0) begin
      $display("MISMATCH line %0d epoch %0d no sol_done within %0d clocks", line_number, epoch,
               WATCHDOG_CLOCKS);
      $fatal(1, "TEST FAILED");
    end
  endtask

  task automatic apply_reset(input int clocks);
    rst_n = 1'b0;
    solve_open = 1'b0;
    idle(clocks);
    rst_n = 1'b1;
  endtask

  task automatic run_vectors(input string path);
    int file;
    string line;
    string op;
    logic [127:0] a, b, c, d, e, f, g, h, i;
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
        "K": begin
          // channel enables, locks and generations
          void'($sscanf(line, "K %h %h %h", a, b, c));
          ch_enable = a;
          ch_lock = b;
          ch_gen = c;
        end
        "Q": begin
          void'($sscanf(line, "Q %h %h", a, b));
          ch_weight[a*`MW_WEIGHT_W+:`MW_WEIGHT_W] = b;
        end
        "G": begin
          void'($sscanf(line, "G %h %h %h %h %h", a, b, c, d, e));
          shd_single = a;
          shd_single_ch = b;
          cfg_median_thresh = c;
          cfg_slew_limit = d;
          holdover = e;
        end
        "M": begin
          // the ninth field is the transmit-epoch correction flag
          void'($sscanf(line, "M %h %h %h %h %h %h %h %h %h", a, b, c, d, e, f, g, h, i));
          latch_valid[a] = b;
          latch_gen[a] = c;
          latch_chip[a] = d;
          latch_frac[a] = e;
          latch_tx_tick[a] = f;
          latch_carr_cyc[a] = g;
          latch_carr_phase[a] = h;
          latch_txc[a] = i;
        end
        "P": begin
          void'($sscanf(line, "P %h %h %h", a, b, c));
          s_pred_wr = 1'b1;
          s_pred_ch = a;
          s_pred_field = b;
          s_pred_wdata = c;
          @(negedge clk);
          s_pred_wr = 1'b0;
        end
        "C": begin
          void'($sscanf(line, "C %h", a));
          s_pred_commit = 1'b1;
          s_pred_commit_ch = a;
          @(negedge clk);
          s_pred_commit = 1'b0;
        end
        "E": begin
          // latch done, optionally with a commit and an edge in the same clock
          void'($sscanf(line, "E %h %h %h %h %h %h", a, b, c, d, e, f));
          done_events = 0;
          latch_done = 1'b1;
          meas_tick = a;
          s_pred_commit = b;
          s_pred_commit_ch = c;
          edge_stb = d;
          tstep_stb = e;
          tstep_ticks = f;
          @(negedge clk);
          latch_done = 1'b0;
          s_pred_commit = 1'b0;
          edge_stb = 1'b0;
          tstep_stb = 1'b0;
          solve_open = 1'b1;
          epoch++;
        end
        "D": begin
          // pulse edge, with an optional step
          void'($sscanf(line, "D %h %h", a, b));
          if (solve_open && done_events != 0)
            $fatal(
                1, "line %0d: the step meant to meet the solve came after sol_done", line_number
            );
          edge_stb = 1'b1;
          tstep_stb = a;
          tstep_ticks = b;
          @(negedge clk);
          edge_stb  = 1'b0;
          tstep_stb = 1'b0;
        end
        "Y": wait_solution();
        "y": begin
          // edge in the sol_done clock
          int count;
          void'($sscanf(line, "y %h %h", a, b));
          count = 0;
          @(negedge clk);
          while (!sol_done && count < WATCHDOG_CLOCKS) begin
            @(negedge clk);
            count++;
          end
          if (!sol_done)
            $fatal(1, "line %0d: no sol_done within %0d clocks", line_number, WATCHDOG_CLOCKS);
          edge_stb = 1'b1;
          tstep_stb = a;
          tstep_ticks = b;
          @(negedge clk);
          edge_stb  = 1'b0;
          tstep_stb = 1'b0;
          wait (done_events != 0);
        end
        "J": begin
          // output step between the last two solutions within a limit
          // a step after the earlier result moves the later one by that step
          logic signed [63:0] difference;
          void'($sscanf(line, "J %h %h", a, b));
          difference = $signed(last_bias) - $signed(previous_bias) - $signed(b[63:0]);
          if (difference < 0) difference = -difference;
          check("output step within the slew limit", difference <= $signed(a[63:0]), 1'b1);
        end
        "A": begin
          // raw bias of the last solution against the bias the latches were built with
          logic signed [63:0] difference;
          void'($sscanf(line, "A %h %h", a, b));
          difference = $signed(sol_raw_bias) - $signed(a[63:0]);
          if (difference < 0) difference = -difference;
          check("raw bias against the true bias", difference <= $signed(b[63:0]), 1'b1);
        end
        "X": begin
          void'($sscanf(line, "X %h %h %h %h %h %h %h", a, b, c, d, e, f, g));
          solve_open = 1'b0;
          check("sol_done count", done_events, 1);
          check("sol_valid", cap_valid, a);
          check("sol_bias", cap_bias, b);
          check("sol_raw_bias", cap_raw_bias, c);
          check("sol_toffs", cap_toffs, d);
          check("sol_used", cap_used, e);
          check("sol_count", cap_count, f);
          check("sol_tick", cap_tick, g);
          done_events = 0;
          previous_bias = last_bias;
          last_bias = cap_bias;
        end
        "V": begin
          // residual read-back
          void'($sscanf(line, "V %h %h %h", a, b, c));
          res_rd_ch = a;
          @(negedge clk);
          @(negedge clk);
          check($sformatf("res_rd_data[%0d]", a), res_rd_data, b);
          check($sformatf("res_rd_status[%0d]", a), res_rd_status, c);
        end
        "U": begin
          // prediction read-back and committed flags
          void'($sscanf(line, "U %h %h %h", a, b, c));
          s_pred_rd_ch = a;
          s_pred_rd_field = b;
          @(negedge clk);
          @(negedge clk);
          check($sformatf("s_pred_rdata[%0d][%0d]", a, b), s_pred_rdata, c);
        end
        "Z": begin
          void'($sscanf(line, "Z %h", a));
          check("pred_committed", pred_committed, a);
        end
        "N": begin
          // no solution may appear
          check("sol_done count", done_events, 0);
        end
        default: $fatal(1, "vector line %0d: unknown %s", line_number, line);
      endcase
    end
    $fclose(file);
  endtask

  longint clocks = 0;
  longint clock_limit = 64'd50000000;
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
    latch_done = 1'b0;
    meas_tick = '0;
    ch_enable = '0;
    ch_lock = '0;
    ch_gen = '0;
    for (int ch = 0; ch < `MW_NCH; ch++) begin
      ch_weight[ch*`MW_WEIGHT_W+:`MW_WEIGHT_W] = `MW_RST_WEIGHT;
      latch_valid[ch] = 1'b0;
      latch_gen[ch] = '0;
      latch_chip[ch] = '0;
      latch_frac[ch] = '0;
      latch_tx_tick[ch] = '0;
      latch_carr_cyc[ch] = '0;
      latch_carr_phase[ch] = '0;
      latch_txc[ch] = 1'b0;
    end
    shd_single = 1'b0;
    shd_single_ch = '0;
    cfg_median_thresh = '0;
    cfg_slew_limit = '0;
    holdover = 1'b0;
    s_pred_wr = 1'b0;
    s_pred_ch = '0;
    s_pred_field = '0;
    s_pred_wdata = '0;
    s_pred_commit = 1'b0;
    s_pred_commit_ch = '0;
    s_pred_rd_ch = '0;
    s_pred_rd_field = '0;
    res_rd_ch = '0;
    if (!$value$plusargs("out=%s", out)) $fatal(1, "no +out=DIR");
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "solution";
    run_vectors({out, "/", scenario, ".vec"});
    $display("%0d epochs, %0d checks, %0d mismatches", epoch, checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED");
    $finish;
  end

endmodule
