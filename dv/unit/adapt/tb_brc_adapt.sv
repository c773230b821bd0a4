// Threshold controller testbench

module tb_brc_adapt;
  import brc_pkg::*;
  import brc_model_pkg::*;

  localparam int WATCHDOG_CYCLES = 2000000;
  localparam int TAU_TOP = (1 << LLR_MAG_W) - 1;
  localparam int GAP = 3;

  // Controller state as the model reports it
  typedef struct {
    int tau;
    int dir_up;
    int count;
    int fails;
    int last;
    int held;
    int windows;
    int probing;
    int bound_seen;
  } view_t;

  // Window outcomes that the model went through
  typedef struct {
    int unsigned events;
    int unsigned counted;
    int unsigned windows;
    int unsigned probes;
    int unsigned kept;
    int unsigned backs;
    int unsigned turn_max;
    int unsigned turn_min;
    int unsigned reach_max;
    int unsigned reach_min;
    int unsigned quiet;
    int unsigned bounds;
    int unsigned win_zero;
    int unsigned probe_zero;
    int unsigned restarts;
    int unsigned restart_at_end;
    int unsigned resets;
  } tally_t;

  logic                              clk;
  logic                              rst_n;

  // Ports
  logic                              evt_valid;
  brc_adapt_evt_t                    evt;
  brc_adapt_cfg_t                    cfg        [PROFILES];
  logic                              restart    [PROFILES];
  logic              [LLR_MAG_W-1:0] restart_tau[PROFILES];
  logic              [LLR_MAG_W-1:0] tau        [PROFILES];
  brc_adapt_status_t                 status     [PROFILES];
  logic                              bound      [PROFILES];

  // Run state
  int unsigned                       seed;
  int unsigned                       cycle;
  int unsigned                       errors;
  int unsigned                       checks;
  tally_t                            tally;

  // Configuration that each model controller runs with, and the one a restart brings
  brc_adapt_cfg_t                    model_cfg  [PROFILES];
  brc_adapt_cfg_t                    cfg_next   [PROFILES];
  bit                                cfg_late   [PROFILES];

  // Event that the controllers registered in the last cycle, and the expected pulses
  bit                                pend_valid;
  brc_adapt_evt_t                    pend;
  bit                                exp_bound  [PROFILES];

  brc_adapt u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .evt_valid_i  (evt_valid),
      .evt_i        (evt),
      .cfg_i        (cfg),
      .restart_i    (restart),
      .restart_tau_i(restart_tau),
      .tau_o        (tau),
      .status_o     (status),
      .bound_o      (bound)
  );

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL watchdog after %0d cycles", cycle);
      $fatal(1);
    end
  end

  function automatic brc_adapt_cfg_t make_cfg(bit en, int win, int probe, int hyst, int tau_min,
                                              int tau_max);
    brc_adapt_cfg_t c;
    c.adapt_en = en;
    c.win      = WIN_W'(win);
    c.probe    = PROBE_W'(probe);
    c.hyst     = HYST_W'(hyst);
    c.tau_min  = LLR_MAG_W'(tau_min);
    c.tau_max  = LLR_MAG_W'(tau_max);
    return c;
  endfunction

  function automatic view_t model_view(int p);
    view_t v;
    brc_model_adapt_state(p, v.tau, v.dir_up, v.count, v.fails, v.last, v.held, v.windows,
                          v.probing, v.bound_seen);
    return v;
  endfunction

  function automatic void model_restart(int p, brc_adapt_cfg_t c, int t);
    brc_model_adapt_restart(p, int'(c.adapt_en), t, int'(c.win), int'(c.probe), int'(c.hyst),
                            int'(c.tau_min), int'(c.tau_max));
    model_cfg[p] = c;
  endfunction

  // Feed one event to the model and sort the window end into the tally
  function automatic void model_event(int p, int thresh, bit fail);
    view_t prior;
    view_t post;
    int    result;
    prior = model_view(p);
    result = brc_model_adapt_event(p, thresh, int'(fail));
    post = model_view(p);
    exp_bound[p] = (result & MODEL_ADAPT_BOUND) != 0;
    tally.events++;
    if ((result & MODEL_ADAPT_COUNTED) != 0) tally.counted++;
    if (exp_bound[p]) tally.bounds++;
    if ((result & MODEL_ADAPT_COUNTED) == 0 || post.count != 0) return;
    tally.windows++;
    if (model_cfg[p].win == '0) tally.win_zero++;
    if (prior.probing != 0) begin
      if (post.tau == prior.tau) tally.kept++;
      else tally.backs++;
    end else if (prior.windows + 1 == (1 << model_cfg[p].probe)) begin
      if (model_cfg[p].probe == '0) tally.probe_zero++;
      if (post.last == 0) tally.quiet++;
      else if (post.probing != 0) tally.probes++;
      else if (prior.dir_up != 0) tally.turn_max++;
      else tally.turn_min++;
    end
    if (post.tau != prior.tau && post.tau == int'(model_cfg[p].tau_max)) tally.reach_max++;
    if (post.tau != prior.tau && post.tau == int'(model_cfg[p].tau_min)) tally.reach_min++;
  endfunction

  // Whether the pending event ends a window of profile p
  function automatic bit pend_ends_window(int p);
    view_t v;
    if (!pend_valid || int'(pend.profile) != p || !model_cfg[p].adapt_en) return 1'b0;
    v = model_view(p);
    return (int'(pend.thresh) == v.tau) && (v.count + 1 == (1 << model_cfg[p].win));
  endfunction

  // Apply a clock edge to the model: a restart wins over the event of its own profile
  function automatic void model_edge();
    for (int p = 0; p < PROFILES; p++) exp_bound[p] = 1'b0;
    if (pend_valid && !restart[pend.profile]) begin
      model_event(int'(pend.profile), int'(pend.thresh), pend.fail);
    end
    for (int p = 0; p < PROFILES; p++) begin
      if (restart[p]) begin
        if (pend_ends_window(p)) tally.restart_at_end++;
        model_restart(p, cfg_next[p], int'(restart_tau[p]));
        tally.restarts++;
      end
    end
    pend_valid = evt_valid;
    pend       = evt;
  endfunction

  task automatic check(bit ok, string what, int p, int got, int want);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) begin
        $display("ERROR cycle %0d profile %0d: %s is %0d, expected %0d", cycle, p, what, got, want);
      end
    end
  endtask

  // Compare every output with the model
  task automatic compare();
    for (int p = 0; p < PROFILES; p++) begin
      view_t v;
      bit    at_bound;
      v = model_view(p);
      at_bound = (v.tau == int'(cfg[p].tau_min)) || (v.tau == int'(cfg[p].tau_max));
      check(int'(tau[p]) == v.tau, "tau_o", p, int'(tau[p]), v.tau);
      check(int'(status[p].tau) == v.tau, "status tau", p, int'(status[p].tau), v.tau);
      check(int'(status[p].dir_up) == v.dir_up, "DIR", p, int'(status[p].dir_up), v.dir_up);
      check(int'(status[p].count) == v.count, "COUNT", p, int'(status[p].count), v.count);
      check(int'(status[p].fails) == v.fails, "FAILS", p, int'(status[p].fails), v.fails);
      check(int'(status[p].last) == v.last, "LAST", p, int'(status[p].last), v.last);
      check(int'(status[p].probing) == v.probing, "PROBING", p, int'(status[p].probing), v.probing);
      check(int'(status[p].bound_seen) == v.bound_seen, "BOUND_SEEN", p, int'(status[p].bound_seen),
            v.bound_seen);
      check(status[p].at_bound == at_bound, "at bound", p, int'(status[p].at_bound),
            int'(at_bound));
      check(bound[p] == exp_bound[p], "bound_o", p, int'(bound[p]), int'(exp_bound[p]));
    end
  endtask

  // One cycle with the inputs driven so far, then the model edge and the comparison
  task automatic step();
    @(posedge clk);
    if (rst_n) model_edge();
    @(negedge clk);
    evt_valid = 1'b0;
    for (int p = 0; p < PROFILES; p++) begin
      if (restart[p] && cfg_late[p]) cfg[p] = cfg_next[p];
      restart[p] = 1'b0;
    end
    #1;
    if (rst_n) compare();
  endtask

  task automatic steps(int cycles);
    repeat (cycles) step();
  endtask

  // Drive inputs for the current cycle
  function automatic void drive_event(int p, int thresh, bit fail);
    evt_valid   = 1'b1;
    evt.profile = PROF_W'(p);
    evt.thresh  = LLR_MAG_W'(thresh);
    evt.fail    = fail;
  endfunction

  // The new configuration reaches cfg_i with the restart, or in the next cycle
  function automatic void drive_restart(int p, brc_adapt_cfg_t c, int t, bit late);
    restart[p]     = 1'b1;
    restart_tau[p] = LLR_MAG_W'(t);
    cfg_next[p]    = c;
    cfg_late[p]    = late;
    if (!late) cfg[p] = c;
  endfunction

  task automatic restart_now(int p, brc_adapt_cfg_t c, int t);
    drive_restart(p, c, t, $urandom_range(1));
    step();
  endtask

  // One word of profile p decoded with the controller's threshold, then a gap
  task automatic word(int p, bit fail, int gap = GAP);
    drive_event(p, model_view(p).tau, fail);
    step();
    steps(gap);
  endtask

  // A whole window with the given failures
  task automatic window(int p, int fails, int gap = GAP);
    int words;
    words = 1 << model_cfg[p].win;
    for (int i = 0; i < words; i++) word(p, i < fails, gap);
    if (gap == 0) step();
  endtask

  task automatic expect_tau(int p, int want, string what);
    view_t v;
    v = model_view(p);
    check(v.tau == want && int'(tau[p]) == want, what, p, int'(tau[p]), want);
  endtask

  task automatic apply_reset(int cycles);
    @(negedge clk);
    #2;
    rst_n     = 1'b0;
    evt_valid = 1'b0;
    for (int p = 0; p < PROFILES; p++) begin
      restart[p]     = 1'b0;
      restart_tau[p] = '0;
      cfg[p]         = ADAPT_RESET;
      exp_bound[p]   = 1'b0;
      model_restart(p, ADAPT_RESET, int'(PROFILE_RESET0.erase_thresh));
    end
    pend_valid = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    tally.resets++;
    #1;
    compare();
  endtask

  // Directed: reset values, counting rules and the window
  task automatic test_counting();
    brc_adapt_cfg_t c;
    $display("test: reset values and counting");
    for (int p = 0; p < PROFILES; p++) begin
      check(int'({status[p].dir_up, status[p].tau}) == 'h12, "reset status", p, int'({
            status[p].dir_up, status[p].tau}), 'h12);
    end

    // Event in the first cycle after reset, adaptation off
    word(0, 1'b1);
    check(int'(status[0].count) == 0, "count with ADAPT_EN clear", 0, int'(status[0].count), 0);

    // Counted words only with the controller's threshold
    c = make_cfg(1'b1, 2, 1, 1, 0, 15);
    restart_now(1, c, 4);
    word(1, 1'b1);
    drive_event(1, 3, 1'b1);
    step();
    steps(GAP);
    drive_event(1, 5, 1'b0);
    step();
    steps(GAP);
    word(1, 1'b0);
    word(2, 1'b1);
    check(int'(status[1].count) == 2, "count of matching words", 1, int'(status[1].count), 2);

    // Words in consecutive cycles
    for (int i = 0; i < 6; i++) begin
      drive_event(1, 4, i[0]);
      step();
    end
    steps(GAP);
  endtask

  // Directed: a kept step up to TAU_MAX, a turn there, a step back onto it
  task automatic test_upper_bound();
    $display("test: upper bound");
    restart_now(0, make_cfg(1'b1, 1, 0, 1, 3, 9), 8);
    window(0, 2);
    expect_tau(0, 9, "probe onto TAU_MAX");
    window(0, 0);
    expect_tau(0, 9, "kept step");
    window(0, 1);
    expect_tau(0, 9, "turn at TAU_MAX");
    window(0, 1);
    expect_tau(0, 8, "probe down");
    window(0, 2);
    expect_tau(0, 9, "step back onto TAU_MAX");

    // Restart at TAU_MAX starts downwards
    restart_now(0, make_cfg(1'b1, 0, 0, 0, 3, 9), 9);
    window(0, 1);
    expect_tau(0, 8, "first probe from TAU_MAX");
  endtask

  // Directed: WIN 0 and PROBE 0, a step back onto TAU_MIN and a turn there
  task automatic test_lower_bound();
    $display("test: lower bound");
    restart_now(2, make_cfg(1'b1, 0, 0, 0, 2, 5), 2);
    window(2, 1);
    expect_tau(2, 3, "probe up");
    window(2, 1);
    expect_tau(2, 2, "step back onto TAU_MIN");
    window(2, 1);
    expect_tau(2, 2, "turn at TAU_MIN");
    window(2, 1);
    expect_tau(2, 3, "probe up again");
    window(2, 0);
    expect_tau(2, 3, "kept step");
    window(2, 1);
    window(2, 0);
    window(2, 1);
    window(2, 0);
    expect_tau(2, 5, "up to TAU_MAX");

    // A range of one value turns at every probe
    restart_now(2, make_cfg(1'b1, 0, 0, 0, 6, 6), 6);
    for (int i = 0; i < 4; i++) window(2, 1);
    expect_tau(2, 6, "range of one value");

    // Probe downwards onto TAU_MIN
    restart_now(2, make_cfg(1'b1, 1, 0, 0, 4, 5), 5);
    window(2, 2);
    expect_tau(2, 4, "probe onto TAU_MIN");
    window(2, 1);
    window(2, 2);
    expect_tau(2, 4, "turn at TAU_MIN after a kept step");
  endtask

  // Directed: held windows without failures never probe
  task automatic test_quiet();
    $display("test: quiet windows");
    restart_now(3, make_cfg(1'b1, 1, 1, 0, 0, 15), 7);
    window(3, 0);
    window(3, 0);
    expect_tau(3, 7, "no probe after quiet windows");
    window(3, 0);
    window(3, 1);
    expect_tau(3, 8, "probe after a failing held window");
    window(3, 0);
    expect_tau(3, 8, "kept");
    window(3, 1);
    window(3, 2);
    window(3, 2);
    expect_tau(3, 8, "step back, HYST 0 and equal counts");
  endtask

  // Directed: restarts that meet a window end
  task automatic test_restarts();
    $display("test: restarts");

    // Marked profile: the restart discards the step
    restart_now(1, make_cfg(1'b1, 1, 0, 0, 0, 15), 5);
    word(1, 1'b1);
    drive_event(1, 5, 1'b1);
    step();
    drive_restart(1, make_cfg(1'b1, 2, 1, 0, 0, 15), 11, 1'b1);
    step();
    steps(GAP);
    expect_tau(1, 11, "restart wins over the window end");

    // Same with the configuration arriving with the restart
    restart_now(1, make_cfg(1'b1, 0, 0, 0, 0, 15), 5);
    drive_event(1, 5, 1'b1);
    step();
    drive_restart(1, make_cfg(1'b1, 0, 0, 0, 0, 15), 5, 1'b0);
    step();
    steps(GAP);
    expect_tau(1, 5, "restart wins, early configuration");

    // Unmarked profile: its step is taken while another restarts
    restart_now(3, make_cfg(1'b1, 0, 0, 0, 0, 15), 9);
    drive_event(3, 9, 1'b1);
    step();
    drive_restart(1, make_cfg(1'b1, 0, 0, 0, 0, 15), 3, 1'b1);
    step();
    steps(GAP);
    expect_tau(3, 10, "step of an unmarked profile");

    // Event registered in the restart cycle compares with the new threshold
    drive_event(1, 7, 1'b0);
    drive_restart(1, make_cfg(1'b1, 1, 0, 0, 0, 15), 7, 1'b1);
    step();
    steps(GAP);
    check(int'(status[1].count) == 1, "count after restart", 1, int'(status[1].count), 1);

    // The bound interrupt comes again only after a restart
    restart_now(0, make_cfg(1'b1, 0, 0, 0, 14, 15), 14);
    window(0, 1);
    window(0, 2);
    window(0, 1);
    window(0, 1);
    restart_now(0, make_cfg(1'b1, 0, 0, 0, 14, 15), 14);
    window(0, 1);

    // Restart with adaptation off holds the new threshold
    restart_now(0, make_cfg(1'b0, 0, 0, 0, 0, 15), 12);
    window(0, 1);
    expect_tau(0, 12, "adaptation off");
  endtask

  // Directed: the widest window with every word failing, and the largest HYST
  task automatic test_wide();
    $display("test: widest window");
    restart_now(1, make_cfg(1'b1, WIN_MAX, 0, (1 << HYST_W) - 1, 0, 15), 3);
    window(1, 1 << WIN_MAX, 0);
    check(int'(status[1].last) == (1 << WIN_MAX), "LAST of a full window", 1, int'(status[1].last),
          1 << WIN_MAX);
    window(1, 600, 0);
    restart_now(3, make_cfg(1'b1, 3, (1 << PROBE_W) - 1, 0, 0, 15), 3);
    for (int i = 0; i < (1 << ((1 << PROBE_W) - 1)); i++) window(3, 1, 0);
    expect_tau(3, 4, "probe after the longest hold");
  endtask

  // Directed: reset with events and restarts in flight
  task automatic test_reset();
    $display("test: reset in traffic");
    restart_now(2, make_cfg(1'b1, 0, 0, 0, 0, 15), 8);
    drive_event(2, 8, 1'b1);
    drive_restart(0, make_cfg(1'b1, 0, 0, 0, 0, 15), 1, 1'b1);
    step();
    drive_event(2, 8, 1'b1);
    apply_reset(2);
    expect_tau(2, int'(PROFILE_RESET0.erase_thresh), "after reset");
    drive_restart(2, make_cfg(1'b1, 0, 0, 0, 0, 15), 6, 1'b0);
    drive_event(3, 2, 1'b1);
    step();
    word(2, 1'b1);
    expect_tau(2, 7, "first words after reset");
  endtask

  // Random legal configuration and threshold
  function automatic brc_adapt_cfg_t random_cfg(int max_win);
    int lo;
    int hi;
    lo = $urandom_range(TAU_TOP);
    hi = $urandom_range(TAU_TOP, lo);
    return make_cfg(
        $urandom_range(
            9
        ) != 0,
        $urandom_range(
            max_win
        ),
        $urandom_range(
            3
        ),
        $urandom_range(
            9
        ) == 0 ? $urandom_range(
            (1 << HYST_W) - 1
        ) : $urandom_range(
            3
        ),
        lo,
        hi
    );
  endfunction

  function automatic int random_tau(brc_adapt_cfg_t c);
    if (!c.adapt_en && $urandom_range(3) == 0) return $urandom_range(TAU_TOP);
    return $urandom_range(int'(c.tau_max), int'(c.tau_min));
  endfunction

  // Random traffic: each profile has a best threshold and fails more away from it
  task automatic test_random(int unsigned words, int gap_max, int restart_pct, int max_win,
                             int unsigned reset_at);
    int best[PROFILES];
    int slope[PROFILES];
    int unsigned sent;
    int unsigned next_report;
    $display("test: random traffic, %0d words", words);
    for (int p = 0; p < PROFILES; p++) begin
      brc_adapt_cfg_t c;
      best[p] = $urandom_range(TAU_TOP);
      slope[p] = $urandom_range(12, 3);
      c = random_cfg(max_win);
      restart_now(p, c, random_tau(c));
    end
    sent = 0;
    next_report = words / 4;
    while (sent < words) begin
      int p;
      int pick;
      int thresh;
      int pct;
      p = $urandom_range(PROFILES - 1);
      pick = $urandom_range(99);
      thresh = model_view(p).tau;
      if (pick < 8) thresh = (thresh + 1) % (TAU_TOP + 1);
      else if (pick < 12) thresh = $urandom_range(TAU_TOP);
      pct = 4 + slope[p] * (thresh > best[p] ? thresh - best[p] : best[p] - thresh);
      drive_event(p, thresh, $urandom_range(99) < (pct > 90 ? 90 : pct));
      for (int q = 0; q < PROFILES; q++) begin
        if ($urandom_range(999) < restart_pct) begin
          brc_adapt_cfg_t c;
          c = random_cfg(max_win);
          drive_restart(q, c, random_tau(c), $urandom_range(1));
        end
      end
      step();
      steps($urandom_range(gap_max));
      sent++;
      if (reset_at != 0 && sent == reset_at) begin
        drive_event($urandom_range(PROFILES - 1), 2, 1'b1);
        apply_reset($urandom_range(3, 1));
        for (int q = 0; q < PROFILES; q++) begin
          brc_adapt_cfg_t c;
          c = random_cfg(max_win);
          restart_now(q, c, random_tau(c));
        end
      end
      if (sent >= next_report) begin
        $display(
            "tb_brc_adapt: %0d words, %0d windows, %0d probes, %0d kept, %0d back at cycle %0d",
            sent, tally.windows, tally.probes, tally.kept, tally.backs, cycle);
        next_report += words / 4;
      end
    end
    steps(4);
  endtask

  task automatic require(int unsigned count, string what);
    if (count == 0) begin
      $display("ERROR the run has no %s", what);
      errors++;
    end
  endtask

  initial begin
    int unsigned words;
    int          gap_max;
    int          restart_pct;
    int          max_win;
    int unsigned reset_at;
    bit          directed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("words=%d", words)) words = 0;
    if (!$value$plusargs("gap=%d", gap_max)) gap_max = 6;
    if (!$value$plusargs("restart_pct=%d", restart_pct)) restart_pct = 2;
    if (!$value$plusargs("max_win=%d", max_win)) max_win = 3;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    directed = $test$plusargs("directed");
    void'($urandom(seed));
    $display("tb_brc_adapt: seed %0d", seed);
    errors     = 0;
    checks     = 0;
    cycle      = 0;
    tally      = '{default: 0};
    pend_valid = 1'b0;
    evt        = '0;
    rst_n      = 1'b0;
    for (int p = 0; p < PROFILES; p++) cfg_late[p] = 1'b0;
    apply_reset(3);

    if (directed) begin
      test_counting();
      test_upper_bound();
      test_lower_bound();
      test_quiet();
      test_restarts();
      test_wide();
      test_reset();
    end
    if (words != 0) test_random(words, gap_max, restart_pct, max_win, reset_at);

    $display("tb_brc_adapt: %0d events, %0d counted, %0d windows, %0d restarts, %0d resets",
             tally.events, tally.counted, tally.windows, tally.restarts, tally.resets);
    $display("tb_brc_adapt: %0d probes, %0d kept, %0d back, %0d turns at TAU_MAX, %0d at TAU_MIN",
             tally.probes, tally.kept, tally.backs, tally.turn_max, tally.turn_min);
    $display(
        "tb_brc_adapt: %0d quiet probe times, %0d bound interrupts, %0d restarts at a window end",
        tally.quiet, tally.bounds, tally.restart_at_end);
    require(tally.kept, "kept step");
    require(tally.backs, "step back");
    require(tally.bounds, "bound interrupt");
    if (directed) begin
      require(tally.turn_max, "turn at TAU_MAX");
      require(tally.turn_min, "turn at TAU_MIN");
      require(tally.reach_max, "step onto TAU_MAX");
      require(tally.reach_min, "step onto TAU_MIN");
      require(tally.quiet, "quiet probe time");
      require(tally.restart_at_end, "restart at a window end");
      require(tally.win_zero, "window of one word");
      require(tally.probe_zero, "probe after every held window");
    end
    if (errors == 0) begin
      $display("PASS %0d checks", checks);
    end else begin
      $display("FAIL %0d errors in %0d checks", errors, checks);
      $fatal(1);
    end
    $finish;
  end

endmodule : tb_brc_adapt
