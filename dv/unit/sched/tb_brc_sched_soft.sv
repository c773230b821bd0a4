// Scheduler soft-path testbench

module tb_brc_sched_soft;
  import brc_pkg::*;
  import brc_soft_pkg::*;
  import brc_model_pkg::brc_model_corr_latency;

  parameter int SOFT_ENGINES = 2;

  localparam int SLOTS = 64;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int INTERPOLATORS = 8;
  localparam int ENTRIES = soft_entries(SOFT_ENGINES);
  localparam int WATCHDOG_CYCLES = 3000000;
  localparam int LATENCY_LIMIT = (1 << LATENCY_W) - 1;

  // Hard decoder model: verdict a fixed time after the word end, verdicts four cycles apart
  localparam int HDD_LATENCY = 120;
  localparam int VERDICT_GAP = 4;

  // Admission decided five cycles after the verdict, and jobs expire when TIME reaches Ug - 3 - X
  localparam int DECIDE_AFTER_VERDICT = 5;
  localparam int REACH_LEAD = 3;

  // Last end after expiries in one cycle: seven pending jobs with one engine, ten with two
  localparam int EXPIRE_END_BOUND = (SOFT_ENGINES > 1) ? 11 : 8;

  // The scheduler reads engine state and urgency a few cycles late, so the testbench checks a
  // binding or an admission only when the estimates differ by more than this
  localparam int ESTIMATE_SLACK = 16;

  // Soft outcome planned for a word, as the soft units will report it
  typedef enum int {
    PLAN_CORRECT,
    PLAN_NO_PASS,
    PLAN_CORR_FAIL,
    PLAN_INTEGRITY
  } plan_e;

  // What the soft units have done with a job
  typedef enum int {
    JOB_OPEN,
    JOB_DONE_CORRECTED,
    JOB_DONE_FAILED,
    JOB_DONE_INTEGRITY
  } job_end_e;

  // Stage of an admitted job as the ports show it
  typedef enum int {
    STAGE_NONE,
    STAGE_QUEUED,
    STAGE_REENC,
    STAGE_READY,
    STAGE_INTERP,
    STAGE_CORR,
    STAGE_COMMIT,
    STAGE_LEAVING,
    STAGE_ENDED
  } stage_e;

  typedef struct {
    int            stream;
    int            slot;
    int            gen;
    int            tag;
    brc_profile_t  profile;
    int            beats;
    longint        take_edge;
    time_t         call_time;
    longint        end_edge;
    time_t         end_stamp;
    longint        deadline;
    time_t         due;
    bit            ended;
    bit            judged;
    longint        verdict_edge;
    bit            ok;
    brc_reason_e   reason;
    int            rho;
    int            hard_err;
    int            margin;
    bit            candidate;
    int            expect_admit;
    bit            decided;
    bit            admitted;
    longint        admit_edge;
    int            admit_number;
    brc_soft_job_t info;
    int            engine;
    stage_e        stage;
    plan_e         plan;
    int            soft_err;
    int            soft_tv;
    job_end_e      job_end;
    bit            aborted;
    bit            commit_seen;
    bit            in_reenc;
    bit            in_interp;
    bit            started;
    bit            in_psel;
    bit            in_corr;
    bit            released;
    bit            done;
    bit            lost;
    time_t         done_time;
    brc_out_side_t side;
    time_t         verdict_time;
    time_t         decide_time;
    time_t         decide_ug;
    time_t         decide_estimate;
    int            estimate[SOFT_ENGINES_MAX];
    int            room;
    int            charge;
    bit            result_seen;
    time_t         result_time;
    time_t         result_ug;
    time_t         start_time;
    time_t         corr_time;
    time_t         finish_time;
    bit            finished;
    bit            expiry_seen;
    time_t         expiry_time;
    longint        expiry_edge;
    longint        final_edge;
  } word_t;

  typedef struct {
    brc_job_tag_t job;
    longint       due;
  } timed_t;

  // Terms of the admission estimate of one engine, as offsets from the decision cycle
  typedef struct {
    int prep;
    int queue;
    int corr;
    int chain;
    int finish;
  } estimate_t;

  logic                                    clk;
  logic                                    rst_n;
  time_t                                   time_now;

  logic                                    slot_avail;
  brc_job_tag_t                            slot_tag;
  logic                                    slot_take;
  brc_word_desc_t                          slot_desc;
  logic                                    word_end;
  brc_job_tag_t                            word_end_job;
  time_t                                   word_end_time;
  logic                                    verdict_valid;
  brc_verdict_t                            verdict;
  logic                                    rel_valid;
  logic                                    rel_ready;
  brc_release_t                            rel;
  logic                                    out_done;
  logic             [           JOB_W-1:0] out_done_slot;
  logic                                    record_valid;
  brc_record_t                             record;
  brc_final_evt_t                          final_evt;

  logic                                    admit_valid;
  brc_admit_t                              admit;
  logic                                    rec_done_valid;
  brc_job_tag_t                            rec_done_job;
  logic             [    SOFT_ENGINES-1:0] reenc_start_valid;
  brc_soft_job_t    [    SOFT_ENGINES-1:0] reenc_start;
  logic             [    SOFT_ENGINES-1:0] reenc_start_ready;
  logic             [    SOFT_ENGINES-1:0] reenc_done_valid;
  brc_job_tag_t     [    SOFT_ENGINES-1:0] reenc_done_job;
  logic             [    SOFT_ENGINES-1:0] interp_load_free;
  logic             [    SOFT_ENGINES-1:0] interp_start_valid;
  brc_soft_job_t    [    SOFT_ENGINES-1:0] interp_start;
  logic             [    SOFT_ENGINES-1:0] interp_start_ready;
  logic             [    SOFT_ENGINES-1:0] interp_done_valid;
  brc_job_tag_t     [    SOFT_ENGINES-1:0] interp_done_job;
  logic             [    SOFT_ENGINES-1:0] dec_valid;
  brc_decision_t    [    SOFT_ENGINES-1:0] dec;
  logic             [    SOFT_ENGINES-1:0] dec_ready;
  logic             [    SOFT_ENGINES-1:0] corr_start_valid;
  brc_soft_job_t    [    SOFT_ENGINES-1:0] corr_start;
  logic             [    SOFT_ENGINES-1:0] corr_start_ready;
  logic             [    SOFT_ENGINES-1:0] corr_result_valid;
  brc_corr_result_t [    SOFT_ENGINES-1:0] corr_result;
  logic             [    SOFT_ENGINES-1:0] commit_go;
  brc_job_tag_t     [    SOFT_ENGINES-1:0] commit_job;
  logic             [    SOFT_ENGINES-1:0] commit_done_valid;
  brc_commit_done_t [    SOFT_ENGINES-1:0] commit_done;
  logic             [    SOFT_ENGINES-1:0] abort_valid;
  brc_job_tag_t     [    SOFT_ENGINES-1:0] abort_job;
  logic             [SOFT_ENGINES_MAX-1:0] engine_busy;
  logic                                    soft_final_valid;
  brc_job_tag_t                            soft_final_job;

  // Backlog test inputs, as the register block would drive them
  logic             [      DEADLINE_W-1:0] dl_min;
  backlog_t                                backlog_limit;
  logic                                    backlog_wait;
  logic                                    backlog_fits;

  logic                                    take_req;
  brc_word_desc_t                          take_desc;

  assign slot_take = take_req && slot_avail;

  always_comb begin
    slot_desc     = take_desc;
    slot_desc.job = slot_tag;
  end

  brc_sched #(
      .OBUF_SLOTS  (SLOTS),
      .SOFT_EN     (1'b1),
      .P           (INTERPOLATORS),
      .SOFT_ENGINES(SOFT_ENGINES)
  ) u_dut (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .time_i                (time_now),
      .slot_avail_o          (slot_avail),
      .slot_tag_o            (slot_tag),
      .slot_take_i           (slot_take),
      .slot_desc_i           (slot_desc),
      .word_end_i            (word_end),
      .word_end_job_i        (word_end_job),
      .word_end_time_i       (word_end_time),
      .verdict_valid_i       (verdict_valid),
      .verdict_i             (verdict),
      .rel_valid_o           (rel_valid),
      .rel_ready_i           (rel_ready),
      .rel_o                 (rel),
      .out_done_i            (out_done),
      .out_done_slot_i       (out_done_slot),
      .retain_valid_i        (1'b0),
      .retain_job_i          ('0),
      .retain_slot_i         ('0),
      .soft_final_valid_o    (soft_final_valid),
      .soft_final_job_o      (soft_final_job),
      .soft_final_corrected_o(),
      .record_valid_o        (record_valid),
      .record_o              (record),
      .final_evt_o           (final_evt),
      .admit_valid_o         (admit_valid),
      .admit_o               (admit),
      .rec_done_valid_i      (rec_done_valid),
      .rec_done_job_i        (rec_done_job),
      .reenc_start_valid_o   (reenc_start_valid),
      .reenc_start_o         (reenc_start),
      .reenc_start_ready_i   (reenc_start_ready),
      .reenc_done_valid_i    (reenc_done_valid),
      .reenc_done_job_i      (reenc_done_job),
      .interp_load_free_i    (interp_load_free),
      .interp_start_valid_o  (interp_start_valid),
      .interp_start_o        (interp_start),
      .interp_start_ready_i  (interp_start_ready),
      .interp_done_valid_i   (interp_done_valid),
      .interp_done_job_i     (interp_done_job),
      .dec_valid_i           (dec_valid),
      .dec_i                 (dec),
      .dec_ready_o           (dec_ready),
      .corr_start_valid_o    (corr_start_valid),
      .corr_start_o          (corr_start),
      .corr_start_ready_i    (corr_start_ready),
      .corr_result_valid_i   (corr_result_valid),
      .corr_result_i         (corr_result),
      .commit_go_o           (commit_go),
      .commit_job_o          (commit_job),
      .commit_done_valid_i   (commit_done_valid),
      .commit_done_i         (commit_done),
      .abort_valid_o         (abort_valid),
      .abort_job_o           (abort_job),
      .engine_busy_o         (engine_busy),
      .dl_min_i              (dl_min),
      .backlog_limit_i       (backlog_limit),
      .backlog_wait_i        (backlog_wait),
      .backlog_fits_o        (backlog_fits)
  );

  // -------------------------------------------------------------------------
  // Settings and shared state

  string                          test_name;
  int unsigned                    seed;
  word_t                          words               [            $];
  int                             slot_word           [        SLOTS];
  int                             stream_words        [      STREAMS] [$];
  int                             pending_jobs        [            $];
  longint                         edge_count;
  int unsigned                    errors;

  // Stage times of the soft units, as the soft latency table gives them (corr_time -1: the bound).
  // With worst_case set, each engine takes the specification's bounds J, D and T_corr instead.
  int                             sel_time;
  int                             reenc_time;
  int                             corr_time;
  int                             handover;
  int                             interp_extra;
  bit                             worst_case;
  bit                             check_deadlines;
  bit                             late_messages;

  // Holds of each engine's stand-in units
  bit          [SOFT_ENGINES-1:0] reenc_hold;
  bit          [SOFT_ENGINES-1:0] interp_keep;
  bit          [SOFT_ENGINES-1:0] corr_hold;
  bit          [SOFT_ENGINES-1:0] commit_hold;

  // Figures
  int unsigned                    admitted_count;
  int unsigned                    corr_start_count;
  int unsigned                    refused_count;
  int unsigned                    corrected_count;
  int unsigned                    failed_count;
  int unsigned                    integrity_count;
  int unsigned                    expired_count;
  int unsigned                    abort_count;
  int unsigned                    late_count;
  int unsigned                    deadline_misses;
  int unsigned                    stall_cycles;
  int unsigned                    max_stall;
  int unsigned                    run_stall;
  longint                         soft_latency_max;
  longint                         soft_latency_min;
  longint                         worst_slack;
  int                             last_corrected_word;
  int unsigned                    records;
  int unsigned                    finals;
  int unsigned                    engine_admits       [ SOFT_ENGINES];
  int unsigned                    binding_checks;
  int unsigned                    admission_checks;
  int unsigned                    finish_checks;

  // Cycles in which both engines passed the same kind of message
  int unsigned                    both_reenc_done;
  int unsigned                    both_interp_start;
  int unsigned                    both_decisions;
  int unsigned                    both_results;
  int unsigned                    both_grants;
  int unsigned                    both_commit_ends;

  // Order of the soft jobs per engine: admission numbers of the last start of each unit and decision
  int                             admit_total;
  int                             last_reenc_number   [ SOFT_ENGINES];
  int                             last_interp_number  [ SOFT_ENGINES];
  int                             last_dec_number     [ SOFT_ENGINES];
  int                             last_corr_number    [ SOFT_ENGINES];

  // Expiry to the end of the job, measured on the job table
  longint                         expire_edge         [brc_job_tag_t];
  int                             expire_end_max;
  int                             expire_burst_max;
  longint                         expire_burst_edge;
  int                             first_expired_word;

  task automatic fail(string message);
    errors++;
    $display("ERROR edge %0d: %s", edge_count, message);
    if (errors > 20) begin
      $display("FAIL too many errors");
      $finish;
    end
  endtask

  function automatic brc_profile_t make_profile(int n, int k, int eta, int deadline, int guard,
                                                int budget, bit soft_en);
    brc_profile_t profile;
    profile              = PROFILE_RESET0;
    profile.n            = N_W'(n);
    profile.k            = N_W'(k);
    profile.eta          = ETA_W'(eta);
    profile.deadline     = DEADLINE_W'(deadline);
    profile.expire_guard = GUARD_W'(guard);
    profile.soft_budget  = BUDGET_W'(budget);
    profile.soft_en      = soft_en;
    profile.out_parity   = 1'b0;
    return profile;
  endfunction

  // Soft latency terms of the interface specification, for one job
  function automatic int ceil_div(int a, int b);
    return (a + b - 1) / b;
  endfunction

  function automatic int larger(int a, int b);
    return (a > b) ? a : b;
  endfunction

  function automatic int job_points(brc_profile_t profile, int rho);
    return int'(profile.n) - int'(profile.k) - rho;
  endfunction

  function automatic int job_groups(brc_profile_t profile, int rho);
    int eta_job;
    eta_job = job_points(profile, rho);
    eta_job = (int'(profile.eta) < eta_job) ? int'(profile.eta) : eta_job;
    return ((1 << eta_job) > INTERPOLATORS) ? (1 << eta_job) / INTERPOLATORS : 1;
  endfunction

  function automatic int iteration_time(brc_profile_t profile, int rho);
    return ceil_div(job_points(profile, rho) + 2, 2) + 4;
  endfunction

  function automatic int root_pace(brc_profile_t profile);
    return ceil_div(int'(profile.n), 18);
  endfunction

  // Occupancy of the interpolators by one job in the stand-in: N iterations of d cycles for the
  // first vector, then G - 1 backward-forward iterations
  function automatic int interp_span(brc_profile_t profile, int rho);
    int points;
    int iter;
    points = job_points(profile, rho);
    iter   = iteration_time(profile, rho);
    return points * iter + (job_groups(profile, rho) - 1) * larger(iter, root_pace(profile));
  endfunction

  // Interpolation to decision: the occupancy, the last root count and the decision
  function automatic int decision_time(brc_profile_t profile, int rho);
    return interp_span(profile, rho) + root_pace(profile) + 16;
  endfunction

  // Correction before the commit, the corrector bound T_corr less the commit
  function automatic int correction_time(brc_profile_t profile, int rho);
    if (corr_time >= 0) return corr_time;
    return brc_model_corr_latency(int'(profile.n), int'(profile.k), rho) - commit_time(profile);
  endfunction

  function automatic int commit_time(brc_profile_t profile);
    return ceil_div(int'(profile.n), 4) + 16;
  endfunction

  // Corrector bound T_corr of the specification, with the commit
  function automatic int spec_corr_time(brc_profile_t profile, int rho);
    int n;
    int m;
    int groups;
    int search;
    int banks;
    int evaluator;
    int forney;
    n      = int'(profile.n);
    m      = int'(profile.n) - int'(profile.k);
    groups = ceil_div(m, 16);
    search = n + m + 10;
    if (groups * m + 18 > search) search = groups * m + 18;
    banks     = (m - rho >= 34) ? 2 : 1;
    evaluator = m + 1 + 17 * (groups - 1) + 8 * (groups - 1) * (groups - 2);
    forney    = groups * (m + (m - 1) / 2 + 3) + (m - 1) % 16 + 2;
    return search + banks * m + evaluator + forney + m + 6 + commit_time(profile);
  endfunction

  // Interval bound J: the first vector's forward pass at the larger of the interpolation bound's
  // first-vector term F and N iterations at the step s, then G - 1 steps; and decision bound D
  function automatic int spec_interval(brc_profile_t profile, int rho);
    int step;
    int points;
    int first;
    step   = larger(iteration_time(profile, rho), root_pace(profile));
    points = job_points(profile, rho);
    first  = larger(points * step, (points + 2) * (points + 2) / 4 + 4 * points + 31);
    return first + (job_groups(profile, rho) - 1) * step + 25;
  endfunction

  function automatic int spec_decision(brc_profile_t profile, int rho);
    return spec_interval(profile, rho) - 9 + root_pace(profile);
  endfunction

  function automatic int spec_corr(brc_profile_t profile, int rho);
    return spec_corr_time(profile, rho) + 4;
  endfunction

  // Terms of the admission test: own bound D + C, run time S and charge Q
  function automatic int spec_own(brc_profile_t profile, int rho);
    return spec_decision(profile, rho) + spec_corr(profile, rho);
  endfunction

  function automatic int spec_run(brc_profile_t profile, int rho);
    return larger(int'(profile.soft_budget), spec_own(profile, rho));
  endfunction

  function automatic int spec_prep(brc_profile_t profile);
    return ceil_div(int'(profile.n), 4) + int'(profile.n) - int'(profile.k) + 1024;
  endfunction

  function automatic int spec_charge(brc_profile_t profile, int rho);
    return larger(larger(spec_interval(profile, rho), spec_corr(profile, rho) + 4),
                  spec_prep(profile));
  endfunction

  // Signed distance from time a to time b
  function automatic int time_gap(time_t a, time_t b);
    time_t diff;
    diff = b - a;
    return diff[TIME_W-1] ? -int'(time_t'(-diff)) : int'(diff);
  endfunction

  // -------------------------------------------------------------------------
  // Clock, time and watchdog

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Start TIME anywhere, so that a run can cross the wrap of the counter
  time_t time_start;

  initial begin
    int start;
    time_start = '0;
    if ($value$plusargs("time_start=%d", start)) time_start = time_t'(start);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) time_now <= time_start;
    else time_now <= time_now + 1'b1;
  end

  always @(posedge clk) begin
    if (edge_count > WATCHDOG_CYCLES) begin
      $display("FAIL watchdog after %0d cycles", edge_count);
      $finish;
    end
  end

  function automatic int job_word(brc_job_tag_t job);
    int word;
    word = slot_word[job.id[SLOT_W-1:0]];
    if ((word < 0) || (words[word].gen != int'(job.gen))) begin
      return -1;
    end
    return word;
  endfunction

  // -------------------------------------------------------------------------
  // Soft unit models
  //
  // Each model samples the scheduler at the rising edge and drives its next
  // cycle. The selector's record is shared, and every other unit is modelled
  // once per engine, answering only its own engine's starts and aborts. A
  // model drops a job when it sees the job's abort.

  timed_t       sel_queue          [           $];
  bit           sel_late;
  brc_job_tag_t sel_late_job;
  bit           reenc_busy         [SOFT_ENGINES];
  brc_job_tag_t reenc_job          [SOFT_ENGINES];
  longint       reenc_due          [SOFT_ENGINES];
  bit           load_busy          [SOFT_ENGINES];
  brc_job_tag_t load_job           [SOFT_ENGINES];
  bit           interp_busy        [SOFT_ENGINES];
  brc_job_tag_t interp_job         [SOFT_ENGINES];
  longint       interp_free_at     [SOFT_ENGINES];
  longint       interp_block_until;
  timed_t       dec_queue          [SOFT_ENGINES] [$];
  bit           corr_busy          [SOFT_ENGINES];
  brc_job_tag_t corr_job           [SOFT_ENGINES];
  longint       corr_due           [SOFT_ENGINES];
  bit           corr_waiting_go    [SOFT_ENGINES];
  longint       commit_due         [SOFT_ENGINES];
  brc_job_tag_t late_job           [SOFT_ENGINES];
  int           late_kind          [SOFT_ENGINES];

  // Corrector bound K of each engine, kept by the admission test's rules
  time_t        corr_bound         [SOFT_ENGINES];

  // Last start in each engine's interpolators
  bit           started_once       [SOFT_ENGINES];
  time_t        last_start         [SOFT_ENGINES];

  // Offsets for the handoff sweep: the message of one stage arrives at a set time
  longint       forced_due;
  int           forced_stage;

  task automatic clear_models();
    sel_queue.delete();
    sel_late = 1'b0;
    for (int e = 0; e < SOFT_ENGINES; e++) begin
      reenc_busy[e]      = 1'b0;
      load_busy[e]       = 1'b0;
      interp_busy[e]     = 1'b0;
      interp_free_at[e]  = 0;
      corr_busy[e]       = 1'b0;
      corr_waiting_go[e] = 1'b0;
      commit_due[e]      = -1;
      late_kind[e]       = 0;
      corr_bound[e]      = '0;
      started_once[e]    = 1'b0;
      dec_queue[e].delete();
    end
    pending_jobs.delete();
  endtask

  task automatic drop_job(int e, brc_job_tag_t job);
    int word;
    word = job_word(job);
    foreach (sel_queue[i]) begin
      if (sel_queue[i].job == job) begin
        if (late_messages) begin
          sel_late     = 1'b1;
          sel_late_job = job;
        end
        sel_queue.delete(i);
        break;
      end
    end
    if (reenc_busy[e] && (reenc_job[e] == job)) begin
      reenc_busy[e] = 1'b0;
      if (late_messages) begin
        late_job[e]  = job;
        late_kind[e] = 2;
      end
    end
    if (load_busy[e] && (load_job[e] == job)) begin
      load_busy[e] = 1'b0;
    end
    if (interp_busy[e] && (interp_job[e] == job)) begin
      interp_busy[e]    = 1'b0;
      interp_free_at[e] = edge_count;
    end
    for (int i = 0; i < dec_queue[e].size(); i++) begin
      if (dec_queue[e][i].job == job) begin
        dec_queue[e].delete(i);
        break;
      end
    end
    if (corr_busy[e] && (corr_job[e] == job)) begin
      corr_busy[e] = 1'b0;
      if (late_messages && !corr_waiting_go[e]) begin
        late_job[e]  = job;
        late_kind[e] = 3;
      end
    end
    if (word >= 0) begin
      words[word].in_reenc  = 1'b0;
      words[word].in_interp = 1'b0;
      words[word].in_psel   = 1'b0;
      words[word].in_corr   = 1'b0;
    end
  endtask

  // Engine e holds a job in INTERP, CORR or COMMIT
  function automatic bit engine_holds(int e, int except = -1);
    foreach (pending_jobs[i]) begin
      int word;
      word = pending_jobs[i];
      if ((word != except) && (words[word].engine == e)
          && (words[word].stage inside {STAGE_INTERP, STAGE_CORR, STAGE_COMMIT})) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic time_t later_time(time_t a, time_t b);
    return (time_gap(a, b) > 0) ? b : a;
  endfunction

  // A start in brc_interp at TIME tau sets K to max(K, tau + D) + C of the job
  task automatic note_interp_start(int e, int word);
    time_t from;
    from = engine_holds(e, word) ? corr_bound[e] : time_now;
    corr_bound[e] =
        later_time(from, time_now + time_t'(spec_decision(words[word].profile, words[word].rho))) +
        time_t'(spec_corr(words[word].profile, words[word].rho));
  endtask

  // A start in brc_corr lowers K to tau + C, or with a job b behind it in INTERP to
  // max(tau_b + D_b + C_b, tau + C + C_b)
  task automatic note_corr_start(int e, int word);
    int    behind;
    time_t lowered;
    behind = -1;
    foreach (pending_jobs[i]) begin
      int job;
      job = pending_jobs[i];
      if ((job != word) && (words[job].engine == e) && (words[job].stage == STAGE_INTERP)) begin
        behind = job;
      end
    end
    lowered = time_now + time_t'(spec_corr(words[word].profile, words[word].rho));
    if (behind >= 0) begin
      lowered = later_time(
          words[behind].start_time + time_t'(spec_own(
              words[behind].profile, words[behind].rho
          )),
          lowered + time_t'(spec_corr(
              words[behind].profile, words[behind].rho))
      );
    end
    if (!engine_holds(e, word) || (time_gap(corr_bound[e], lowered) < 0)) begin
      corr_bound[e] = lowered;
    end
  endtask

  task automatic check_start(int e, string unit, brc_soft_job_t start, inout int last_number,
                             input logic taken);
    int word;
    word = job_word(start.job);
    if ((word < 0) || !words[word].admitted) begin
      fail($sformatf(
           "%s %0d start names job %0d/%0d, which is not an admitted job",
           unit,
           e,
           start.job.id,
           start.job.gen
           ));
      return;
    end
    if (words[word].engine != e) begin
      fail($sformatf(
           "%s %0d start names word %0d, bound to engine %0d", unit, e, word, words[word].engine));
    end
    if (start != words[word].info) begin
      fail($sformatf("%s start %p for word %0d, admitted as %p", unit, start, word, words[word].info
           ));
    end
    if (words[word].admit_number < last_number) begin
      fail($sformatf("%s %0d start of word %0d out of admission order", unit, e, word));
    end
    if (taken) begin
      last_number = words[word].admit_number;
    end
  endtask

  // One engine's re-encoder, interpolators, root counter and corrector
  task automatic engine_models(int e);
    int word;
    bit reenc_sent;
    bit result_sent;

    // Check that every start names one job of this engine, in admission order
    if (reenc_start_valid[e]) begin
      check_start(e, "re-encoder", reenc_start[e], last_reenc_number[e], reenc_start_ready[e]);
    end
    if (interp_start_valid[e]) begin
      check_start(e, "interpolator", interp_start[e], last_interp_number[e], interp_start_ready[e]);
    end
    if (corr_start_valid[e]) begin
      check_start(e, "corrector", corr_start[e], last_corr_number[e], corr_start_ready[e]);
    end
    if (dec_valid[e] && dec_ready[e]) begin
      word = job_word(dec[e].job);
      if ((word >= 0) && words[word].admitted && !words[word].aborted) begin
        if (words[word].admit_number <= last_dec_number[e]) begin
          fail($sformatf("decision of word %0d taken out of admission order", word));
        end
        last_dec_number[e] = words[word].admit_number;
      end
    end

    // Re-encoder
    if (reenc_start_valid[e] && reenc_start_ready[e]) begin
      word = job_word(reenc_start[e].job);
      if ((word < 0) || reenc_busy[e] || load_busy[e]) begin
        fail($sformatf("re-encoder %0d start while busy or for an unknown job", e));
      end else begin
        reenc_busy[e] = 1'b1;
        reenc_job[e]  = reenc_start[e].job;
        reenc_due[e]  = edge_count + longint'(reenc_time);
        if (forced_stage == 2) begin
          reenc_due[e] = forced_due;
        end
        load_busy[e]         = 1'b1;
        load_job[e]          = reenc_start[e].job;
        words[word].in_reenc = 1'b1;
        words[word].stage    = STAGE_REENC;
      end
    end
    reenc_done_valid[e] <= 1'b0;
    reenc_sent = 1'b0;
    if (reenc_busy[e] && (reenc_due[e] <= edge_count + 1)) begin
      reenc_done_valid[e] <= 1'b1;
      reenc_done_job[e]   <= reenc_job[e];
      reenc_busy[e] = 1'b0;
      reenc_sent    = 1'b1;
      word          = job_word(reenc_job[e]);
      if (word >= 0) begin
        words[word].in_reenc = 1'b0;
        words[word].stage    = STAGE_READY;
      end
    end
    reenc_start_ready[e] <= !reenc_busy[e] && !reenc_hold[e];
    interp_load_free[e]  <= !load_busy[e];

    // Interpolators and polynomial selection
    if (interp_start_valid[e] && interp_start_ready[e]) begin
      timed_t entry;
      word = job_word(interp_start[e].job);
      if ((word < 0) || !load_busy[e] || (load_job[e] != interp_start[e].job)) begin
        fail($sformatf("interpolator %0d start for a job whose points are not loaded", e));
      end else begin
        int span;
        int decide;
        span   = interp_span(words[word].profile, words[word].rho) + interp_extra;
        decide = decision_time(words[word].profile, words[word].rho) + interp_extra;
        if (worst_case) begin
          span   = spec_interval(words[word].profile, words[word].rho) - 25;
          decide = spec_decision(words[word].profile, words[word].rho);
        end
        if (interp_keep[e]) begin
          span = WATCHDOG_CYCLES;
        end
        note_interp_start(e, word);
        interp_busy[e]    = 1'b1;
        interp_job[e]     = interp_start[e].job;
        interp_free_at[e] = edge_count + longint'(span);
        load_busy[e]      = 1'b0;
        entry.job         = interp_start[e].job;
        entry.due         = edge_count + longint'(decide);
        if (forced_stage == 4) begin
          entry.due = forced_due;
        end
        dec_queue[e].push_back(entry);
        words[word].in_interp  = 1'b1;
        words[word].started    = 1'b1;
        words[word].in_psel    = 1'b1;
        words[word].start_time = time_now;
        started_once[e]        = 1'b1;
        last_start[e]          = time_now;
        words[word].stage      = STAGE_INTERP;
      end
    end
    interp_done_valid[e] <= 1'b0;
    if (interp_busy[e] && (interp_free_at[e] <= edge_count + 1)) begin
      interp_done_valid[e] <= 1'b1;
      interp_done_job[e]   <= interp_job[e];
      interp_busy[e] = 1'b0;
      word           = job_word(interp_job[e]);
      if (word >= 0) begin
        words[word].in_interp = 1'b0;
      end
    end
    interp_start_ready[e] <= !interp_busy[e]
                             && (edge_count + 1 >= interp_free_at[e] + longint'(handover))
                             && (edge_count + 1 >= interp_block_until);

    // Decisions leave in start order, each held until it is taken
    if (dec_valid[e] && dec_ready[e]) begin
      word = job_word(dec[e].job);
      if ((dec_queue[e].size() > 0) && (dec_queue[e][0].job == dec[e].job)) begin
        void'(dec_queue[e].pop_front());
      end
      if ((word >= 0) && !words[word].aborted) begin
        words[word].in_psel = 1'b0;
        if (!dec[e].pass) begin
          words[word].job_end = JOB_DONE_FAILED;
          words[word].stage   = STAGE_LEAVING;
        end
        if (dec[e].pass && !(corr_start_valid[e] && corr_start_ready[e])) begin
          fail($sformatf("passing decision of engine %0d taken without a corrector start", e));
        end
      end
    end
    if (corr_start_valid[e] && !(dec_valid[e] && dec_ready[e] && dec[e].pass)) begin
      fail($sformatf("corrector %0d start without a passing decision of its engine", e));
    end
    if (!(dec_valid[e] && !dec_ready[e])) begin
      dec_valid[e] <= 1'b0;
      if ((dec_queue[e].size() > 0) && (dec_queue[e][0].due <= edge_count + 1)) begin
        word = job_word(dec_queue[e][0].job);
        dec_valid[e] <= 1'b1;
        dec[e]       <= '0;
        dec[e].job   <= dec_queue[e][0].job;
        dec[e].pass  <= (word >= 0) && (words[word].plan != PLAN_NO_PASS);
        dec[e].index <= TV_W'((word >= 0) ? words[word].soft_tv : 0);
      end
    end else if ((dec_queue[e].size() == 0) || (dec_queue[e][0].job != dec[e].job)) begin
      // The job of the decision on offer was aborted
      dec_valid[e] <= 1'b0;
    end

    // Note the time and urgency of each result
    if (corr_result_valid[e]) begin
      word = job_word(corr_result[e].job);
      if ((word >= 0) && !words[word].result_seen) begin
        words[word].result_seen = 1'b1;
        words[word].result_time = time_now;
        words[word].result_ug   = urgency_past[words[word].stream][2];
      end
    end

    // Corrector and commit
    if (corr_start_valid[e] && corr_start_ready[e]) begin
      word = job_word(corr_start[e].job);
      if ((word < 0) || corr_busy[e]) begin
        fail($sformatf("corrector %0d start while busy or for an unknown job", e));
      end else begin
        if ((corr_start[e].rel_keep != words[word].profile.rel.soft_keep)
            || (corr_start[e].rel_fix != words[word].profile.rel.soft_fix)) begin
          fail($sformatf(
               "corrector start of word %0d with reliabilities %0d and %0d",
               word,
               corr_start[e].rel_keep,
               corr_start[e].rel_fix
               ));
        end
        corr_start_count++;
        note_corr_start(e, word);
        corr_busy[e] = 1'b1;
        corr_job[e]  = corr_start[e].job;
        corr_due[e]  = edge_count + longint'(correction_time(words[word].profile, words[word].rho));
        if (worst_case) begin
          corr_due[e] = edge_count + longint'(spec_corr_time(words[word].profile, words[word].rho) -
                                              commit_time(words[word].profile) - 2);
        end
        corr_waiting_go[e] = 1'b0;
        if (forced_stage == 5) begin
          corr_due[e] = forced_due;
        end
        words[word].in_corr   = 1'b1;
        words[word].stage     = STAGE_CORR;
        words[word].corr_time = time_now;
      end
    end
    if (commit_go[e]) begin
      word = job_word(commit_job[e]);
      if (!corr_busy[e] || !corr_waiting_go[e] || (commit_job[e] != corr_job[e]) || (word < 0)
          || words[word].aborted) begin
        fail($sformatf(
             "commit %0d of job %0d/%0d, which is not waiting for one",
             e,
             commit_job[e].id,
             commit_job[e].gen
             ));
      end else begin
        words[word].commit_seen = 1'b1;
        commit_due[e]           = edge_count + longint'(commit_time(words[word].profile));
      end
    end
    corr_result_valid[e] <= 1'b0;
    commit_done_valid[e] <= 1'b0;
    result_sent = 1'b0;
    if (corr_busy[e] && !corr_waiting_go[e] && !corr_hold[e] && (corr_due[e] <= edge_count + 1))
    begin
      word = job_word(corr_job[e]);
      corr_result_valid[e]     <= 1'b1;
      corr_result[e].job       <= corr_job[e];
      corr_result[e].ok        <= (words[word].plan != PLAN_CORR_FAIL);
      corr_result[e].err_count <= ERRCNT_W'(words[word].soft_err);
      corr_result[e].tv_index  <= TV_W'(words[word].soft_tv);
      result_sent = 1'b1;
      if (words[word].plan == PLAN_CORR_FAIL) begin
        corr_busy[e]        = 1'b0;
        words[word].in_corr = 1'b0;
        words[word].job_end = JOB_DONE_FAILED;
        words[word].stage   = STAGE_LEAVING;
      end else begin
        corr_waiting_go[e] = 1'b1;
        commit_due[e]      = -1;
        words[word].stage  = STAGE_COMMIT;
      end
    end else if (corr_busy[e] && corr_waiting_go[e] && !commit_hold[e] && (commit_due[e] >= 0)
                 && (commit_due[e] <= edge_count + 1)) begin
      word = job_word(corr_job[e]);
      commit_done_valid[e]        <= 1'b1;
      commit_done[e].job          <= corr_job[e];
      commit_done[e].integrity_ok <= (words[word].plan != PLAN_INTEGRITY);
      corr_busy[e] = 1'b0;
      words[word].in_corr = 1'b0;
      words[word].stage = STAGE_LEAVING;
      words[word].finished = 1'b1;
      words[word].finish_time = time_now + 1'b1;
      words[word].job_end     = (words[word].plan == PLAN_INTEGRITY) ? JOB_DONE_INTEGRITY
                                                                     : JOB_DONE_CORRECTED;
      check_finish(word);
    end
    corr_start_ready[e] <= !corr_busy[e];

    // Send a message of an aborted job that was already under way
    if ((late_kind[e] == 2) && !reenc_sent) begin
      late_count++;
      reenc_done_valid[e] <= 1'b1;
      reenc_done_job[e]   <= late_job[e];
      late_kind[e] = 0;
    end
    if ((late_kind[e] == 3) && !result_sent) begin
      late_count++;
      corr_result_valid[e]     <= 1'b1;
      corr_result[e].job       <= late_job[e];
      corr_result[e].ok        <= 1'b1;
      corr_result[e].err_count <= '0;
      corr_result[e].tv_index  <= '0;
      late_kind[e] = 0;
    end
  endtask

  // Count the cycles in which both engines pass the same kind of message
  task automatic note_both();
    if (SOFT_ENGINES < 2) begin
      return;
    end
    if (&reenc_done_valid) both_reenc_done++;
    if (&(interp_start_valid & interp_start_ready)) both_interp_start++;
    if (&(dec_valid & dec_ready)) both_decisions++;
    if (&corr_result_valid) both_results++;
    if (&commit_go) both_grants++;
    if (&commit_done_valid) both_commit_ends++;
  endtask

  // Print every message between the scheduler and the soft units (+trace)
  bit trace_on;

  task automatic trace_ports();
    if (admit_valid) begin
      $display("edge %0d: word %0d admitted %0d to engine %0d", edge_count, job_word(admit.info.job
               ), admit.admitted, admit.engine);
    end
    for (int e = 0; e < SOFT_ENGINES; e++) begin
      if (reenc_start_valid[e] && reenc_start_ready[e]) begin
        $display("edge %0d: engine %0d re-encodes word %0d", edge_count, e, job_word(
                 reenc_start[e].job));
      end
      if (reenc_done_valid[e]) begin
        $display("edge %0d: engine %0d re-encoded word %0d", edge_count, e, job_word(
                 reenc_done_job[e]));
      end
      if (interp_start_valid[e] && interp_start_ready[e]) begin
        $display("edge %0d: engine %0d interpolates word %0d", edge_count, e, job_word(
                 interp_start[e].job));
      end
      if (dec_valid[e] && dec_ready[e]) begin
        $display("edge %0d: engine %0d decided word %0d, pass %0d", edge_count, e, job_word(
                 dec[e].job), dec[e].pass);
      end
      if (corr_result_valid[e]) begin
        $display("edge %0d: engine %0d corrected word %0d, ok %0d", edge_count, e, job_word(
                 corr_result[e].job), corr_result[e].ok);
      end
      if (commit_go[e]) begin
        $display("edge %0d: engine %0d commits word %0d", edge_count, e, job_word(commit_job[e]));
      end
      if (commit_done_valid[e]) begin
        $display("edge %0d: engine %0d committed word %0d, integrity %0d", edge_count, e, job_word(
                 commit_done[e].job), commit_done[e].integrity_ok);
      end
      if (abort_valid[e]) begin
        $display("edge %0d: engine %0d aborts word %0d", edge_count, e, job_word(abort_job[e]));
      end
    end
    if (soft_final_valid) begin
      $display("edge %0d: word %0d ends", edge_count, job_word(soft_final_job));
    end
  endtask

  task automatic soft_models();
    int word;
    bit rec_sent;
    if (trace_on) begin
      trace_ports();
    end

    note_both();

    // Aborts: at most one a cycle, each to the engine that the job is bound to
    if ($countones(abort_valid) > 1) begin
      fail($sformatf("aborts %b in one cycle", abort_valid));
    end
    for (int e = 0; e < SOFT_ENGINES; e++) begin
      if (abort_valid[e]) begin
        abort_count++;
        word = job_word(abort_job[e]);
        if ((word < 0) || !words[word].admitted || (words[word].job_end != JOB_OPEN)
            || words[word].aborted) begin
          fail($sformatf(
               "abort %0d of job %0d/%0d, which is not a live soft job",
               e,
               abort_job[e].id,
               abort_job[e].gen
               ));
        end else begin
          if (words[word].engine != e) begin
            fail($sformatf(
                 "abort of word %0d on engine %0d, bound to engine %0d", word, e, words[word].engine
                 ));
          end
          words[word].aborted = 1'b1;
        end
        drop_job(e, abort_job[e]);
      end
    end

    // Admission
    if (admit_valid) begin
      word = job_word(admit.info.job);
      if ((word < 0) || !words[word].candidate || words[word].decided) begin
        fail($sformatf("admission decision for job %0d, which is not a candidate", admit.info.job.id
             ));
      end else begin
        words[word].decided         = 1'b1;
        words[word].admitted        = admit.admitted;
        words[word].admit_edge      = edge_count;
        words[word].decide_time     = words[word].verdict_time + time_t'(DECIDE_AFTER_VERDICT);
        words[word].decide_ug       = urgency_past[words[word].stream][2];
        words[word].decide_estimate = u_dut.g_soft.u_soft.u_admit.estimate_o;
        if (time_now - 1'b1 != words[word].decide_time) begin
          fail($sformatf(
               "decision for word %0d at TIME %0d, %0d cycles after its verdict",
               word,
               time_now - 1'b1,
               time_gap(
                   words[word].verdict_time, time_now - 1'b1
               )
               ));
        end
        if ((edge_count - words[word].verdict_edge < 2)
            || (edge_count - words[word].verdict_edge > 8)) begin
          fail($sformatf(
               "decision for word %0d %0d edges after its verdict",
               word,
               edge_count - words[word].verdict_edge
               ));
        end
        if ((words[word].expect_admit >= 0) && (int'(admit.admitted) != words[word].expect_admit))
        begin
          fail($sformatf(
               "word %0d admitted %0d, expected %0d", word, admit.admitted, words[word].expect_admit
               ));
        end
        check_decision(word);
        if (admit.admitted) begin
          timed_t entry;
          int     points;
          admitted_count++;
          words[word].admit_number = admit_total;
          words[word].info         = admit.info;
          words[word].engine       = int'(admit.engine);
          words[word].stage        = STAGE_QUEUED;
          admit_total++;
          if (int'(admit.engine) >= SOFT_ENGINES) begin
            fail($sformatf("word %0d bound to engine %0d", word, admit.engine));
            words[word].engine = 0;
          end
          engine_admits[words[word].engine]++;
          words[word].charge = engine_charge(words[word].engine, word);
          pending_jobs.push_back(word);
          points = job_points(words[word].profile, words[word].rho);
          if ((int'(admit.info.n) != int'(words[word].profile.n))
              || (int'(admit.info.rho) != words[word].rho) || (int'(admit.info.points) != points)
              || (int'(admit.info.eta_job) != ((int'(words[word].profile.eta) < points) ?
                  int'(words[word].profile.eta) : points))
              || (admit.info.rel_keep != words[word].profile.rel.soft_keep)
              || (admit.info.rel_fix != words[word].profile.rel.soft_fix)) begin
            fail($sformatf("job description %p of word %0d", admit.info, word));
          end
          if (!words[word].profile.soft_en || (points < 2)) begin
            fail($sformatf("word %0d admitted against the profile or its erasures", word));
          end
          entry.job = admit.info.job;
          entry.due = words[word].end_edge + longint'(sel_time);
          if (forced_stage == 1) begin
            entry.due = forced_due;
          end
          if (entry.due <= edge_count) begin
            entry.due = edge_count + 1;
          end
          sel_queue.push_back(entry);
        end else begin
          refused_count++;
        end
      end
    end

    // Record written
    rec_done_valid <= 1'b0;
    rec_sent = 1'b0;
    foreach (sel_queue[i]) begin
      if (sel_queue[i].due <= edge_count + 1) begin
        rec_done_valid <= 1'b1;
        rec_done_job   <= sel_queue[i].job;
        sel_queue.delete(i);
        rec_sent = 1'b1;
        break;
      end
    end
    if (sel_late && !rec_sent) begin
      late_count++;
      rec_done_valid <= 1'b1;
      rec_done_job   <= sel_late_job;
      sel_late = 1'b0;
    end

    for (int e = 0; e < SOFT_ENGINES; e++) begin
      engine_models(e);
    end
  endtask

  // -------------------------------------------------------------------------
  // Stream urgency and backlog by the specification's rules
  //
  // A stream's words count from their end until their release. U_s is the
  // least D_w less the output beats of the stream's words up to and
  // including w, and Ug_s also takes off EXPIRE_GUARD_w. X_s sums the beats
  // of every other stream that the output serves first.

  function automatic bit model_urgency(int stream, bit guarded, output time_t urgency);
    int beats;
    bit found;
    beats   = 0;
    found   = 1'b0;
    urgency = '0;
    for (int i = 0; i < stream_words[stream].size(); i++) begin
      int    word;
      time_t key;
      word = stream_words[stream][i];
      if (!words[word].ended) begin
        break;
      end
      beats += words[word].beats;
      key = words[word].due - time_t'(beats);
      if (guarded) begin
        key -= time_t'(words[word].profile.expire_guard);
      end
      if (!found || (time_gap(urgency, key) < 0)) begin
        urgency = key;
      end
      found = 1'b1;
    end
    return found;
  endfunction

  function automatic int model_remaining(int stream);
    int beats;
    beats = 0;
    for (int i = 0; i < stream_words[stream].size(); i++) begin
      if (!words[stream_words[stream][i]].ended) begin
        break;
      end
      beats += words[stream_words[stream][i]].beats;
    end
    return beats;
  endfunction

  function automatic int model_backlog(int stream);
    time_t own;
    time_t other;
    int    beats;
    beats = 0;
    if (!model_urgency(stream, 1'b0, own)) begin
      return 0;
    end
    for (int t = 0; t < STREAMS; t++) begin
      if ((t != stream) && model_urgency(t, 1'b0, other)) begin
        if ((time_gap(own, other) < 0) || ((other == own) && (t < stream))) begin
          beats += model_remaining(t);
        end
      end
    end
    return beats;
  endfunction

  // TIME at which the first expiry rule fires for a pending job of the stream, Ug - 3 - X
  function automatic time_t model_reach(int stream);
    time_t urgency;
    void'(model_urgency(stream, 1'b1, urgency));
    return urgency - time_t'(REACH_LEAD) - time_t'(model_backlog(stream));
  endfunction

  // -------------------------------------------------------------------------
  // Admission estimate of each engine
  //
  // E_e = max(E_prep, B_e + W_e + S_j, H_e + W_e + D_j + C_j, K_e + W_e + C_j,
  // H_e + W_e + Dmax_e + C_j) from the jobs bound to engine e, as offsets from the decision
  // cycle, with the charges Q* that each job was given at its admission.

  // Last root count and decision of a job after the next start in the interpolators
  localparam int DECIDE_TAIL = 45;

  // Re-encoding of the next job after a start in the interpolators
  localparam int REENC_HOLD = 1024;

  // Charge Q* of a job bound to engine e: its Q, at least the C of every live job of the engine,
  // plus the amount by which its preparation exceeds the smallest charge of a waiting job
  function automatic int engine_charge(int e, int word);
    int charge;
    int least;
    charge = spec_charge(words[word].profile, words[word].rho);
    least  = -1;
    foreach (pending_jobs[i]) begin
      int job;
      job = pending_jobs[i];
      if ((job != word) && (words[job].engine == e) && (words[job].stage inside {STAGE_QUEUED,
          STAGE_REENC, STAGE_READY, STAGE_INTERP, STAGE_CORR, STAGE_COMMIT})) begin
        charge = larger(charge, spec_corr(words[job].profile, words[job].rho));
        if ((words[job].stage inside {STAGE_QUEUED, STAGE_REENC, STAGE_READY})
            && ((least < 0) || (words[job].charge < least))) begin
          least = words[job].charge;
        end
      end
    end
    if (least >= 0) begin
      charge += larger(0, spec_prep(words[word].profile) - least);
    end
    return charge;
  endfunction

  // Number of engine e's jobs in a stage set, and the C of its job in CORR or COMMIT
  function automatic int engine_count(int e, stage_e stage);
    int count;
    count = 0;
    foreach (pending_jobs[i]) begin
      if ((words[pending_jobs[i]].engine == e) && (words[pending_jobs[i]].stage == stage)) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic int ahead_corr(int e);
    foreach (pending_jobs[i]) begin
      int job;
      job = pending_jobs[i];
      if ((words[job].engine == e) && (words[job].stage inside {STAGE_CORR, STAGE_COMMIT})) begin
        return spec_corr(words[job].profile, words[job].rho);
      end
    end
    return 0;
  endfunction

  function automatic estimate_t engine_estimate(int e, int word, time_t now);
    estimate_t    result;
    brc_profile_t profile;
    int           rho;
    int           run;
    int           start;
    int           held;
    int           charges;
    int           backlog;
    int           oldest;
    int           decide_max;
    profile    = words[word].profile;
    rho        = words[word].rho;
    run        = spec_run(profile, rho);
    start      = 0;
    charges    = 0;
    oldest     = -1;
    decide_max = 0;
    foreach (pending_jobs[i]) begin
      int job;
      job = pending_jobs[i];
      if ((job != word) && (words[job].engine == e)
          && (words[job].stage inside {STAGE_QUEUED, STAGE_REENC, STAGE_READY})) begin
        charges += words[job].charge;
        decide_max = larger(decide_max, spec_decision(words[job].profile, words[job].rho));
        if ((oldest < 0) || (words[job].admit_number < words[oldest].admit_number)) begin
          oldest = job;
        end
      end
    end

    // Start estimate B: the oldest waiting job's preparation, which also waits for the
    // re-encoding behind the last start, or the job in the interpolators
    if ((oldest >= 0) && (words[oldest].stage != STAGE_READY)) begin
      start = larger(start,
                     time_gap(now, words[oldest].decide_time) + spec_prep(words[oldest].profile));
      if (started_once[e]) begin
        start = larger(start, time_gap(now, last_start[e]) + REENC_HOLD);
      end
    end
    if (interp_busy[e] && (job_word(interp_job[e]) >= 0)) begin
      int job;
      job   = job_word(interp_job[e]);
      start = larger(start, time_gap(now, words[job].start_time) + words[job].charge);
    end

    // Start estimate H: brc_psel holds the start while two jobs are in INTERP
    held = start;
    if (engine_count(e, STAGE_INTERP) == 2) begin
      held = larger(held, time_gap(now, last_start[e]) + larger(ahead_corr(e), DECIDE_TAIL));
    end

    backlog       = engine_holds(e) ? larger(0, time_gap(now, corr_bound[e])) : 0;
    result.prep   = spec_prep(profile) + run;
    result.queue  = larger(start + charges + run, held + charges + spec_own(profile, rho));
    result.corr   = backlog + charges + spec_corr(profile, rho);
    result.chain  = held + charges + decide_max + spec_corr(profile, rho);
    result.finish = larger(larger(result.prep, result.queue), larger(result.corr, result.chain));
    return result;
  endfunction

  // Check the binding and the admission of a decided candidate wherever the estimates leave no
  // doubt: the smaller estimate, engine 0 on a tie, admitted when it is not later than Ug - 3 - X
  // and fewer than three jobs wait
  bit decision_checks;

  task automatic check_decision(int word);
    estimate_t estimates[SOFT_ENGINES];
    time_t     now;
    time_t     urgency;
    int        best;
    int        expected;
    int        waiting;
    int        reach;
    bit        clear;
    now      = time_now - 1'b1;
    best     = 0;
    expected = 0;
    for (int e = 0; e < SOFT_ENGINES; e++) begin
      estimates[e]            = engine_estimate(e, word, now);
      words[word].estimate[e] = estimates[e].finish;
      if ((e == 0) || (estimates[e].finish < best)) begin
        best     = estimates[e].finish;
        expected = e;
      end
    end

    // Binding
    clear = 1'b1;
    if (SOFT_ENGINES > 1) begin
      clear = (estimates[SOFT_ENGINES-1].finish > estimates[0].finish + ESTIMATE_SLACK)
              || (estimates[0].finish > estimates[SOFT_ENGINES-1].finish + ESTIMATE_SLACK);
      if (!clear) begin
        // Both estimates are E_prep, well clear of the other terms
        clear = 1'b1;
        for (int e = 0; e < SOFT_ENGINES; e++) begin
          clear &= larger(larger(estimates[e].queue, estimates[e].corr), estimates[e].chain) <
              estimates[e].prep - ESTIMATE_SLACK;
        end
      end
    end
    if (decision_checks && admit.admitted && clear) begin
      binding_checks++;
      if (int'(admit.engine) != expected) begin
        fail($sformatf(
             "word %0d bound to engine %0d with estimates +%0d and +%0d, expected engine %0d",
             word,
             admit.engine,
             estimates[0].finish,
             estimates[SOFT_ENGINES-1].finish,
             expected
             ));
      end
    end

    // Admission
    waiting = 0;
    foreach (pending_jobs[i]) begin
      if (words[pending_jobs[i]].stage inside {STAGE_QUEUED, STAGE_REENC, STAGE_READY}) begin
        waiting++;
      end
    end
    if (!model_urgency(words[word].stream, 1'b1, urgency)) begin
      return;
    end
    reach            = time_gap(now, model_reach(words[word].stream));
    words[word].room = reach - best;
    if (trace_on) begin
      $display("edge %0d: word %0d decided with Ug - 3 - X - E %0d, X %0d", edge_count, word,
               words[word].room, model_backlog(words[word].stream));
    end
    if (decision_checks && (waiting < 3) && words[word].profile.soft_en && (job_points(
            words[word].profile, words[word].rho
        ) >= 2) &&
            ((words[word].room > ESTIMATE_SLACK) || (words[word].room < -ESTIMATE_SLACK))) begin
      admission_checks++;
      if (admit.admitted != (words[word].room >= 0)) begin
        fail($sformatf(
             "word %0d admitted %0d with estimate +%0d and Ug - 3 - X at +%0d",
             word,
             admit.admitted,
             best,
             reach
             ));
      end
    end
  endtask

  // A job that every unit ran within its bounds finishes within the estimate of its engine
  bit finish_check_on;
  int finish_margin_min;

  task automatic check_finish(int word);
    int margin;
    if (!finish_check_on) begin
      return;
    end
    margin = time_gap(
        words[word].finish_time,
        words[word].decide_time + time_t'(words[word].estimate[words[word].engine])
    );
    finish_checks++;
    if (margin < finish_margin_min) begin
      finish_margin_min = margin;
    end
    if (margin < -2) begin
      fail($sformatf(
           "word %0d finished %0d cycles after its estimate on engine %0d",
           word,
           -margin,
           words[word].engine
           ));
    end
  endtask

  // -------------------------------------------------------------------------
  // Scoreboard

  int done_word_1;
  int done_word_2;

  // Expected sideband of a word once it leaves
  function automatic brc_out_side_t expected_side(int word);
    brc_out_side_t side;
    side           = '0;
    side.tag       = TAG_W'(words[word].tag);
    side.stream    = STREAM_W'(words[word].stream);
    side.path      = '{combined: 1'b0, soft_dec: words[word].admitted};
    side.outcome   = OUTCOME_UNCORRECTABLE;
    side.err_count = ERRCNT_W'(words[word].hard_err);
    if (words[word].ok) begin
      side.outcome = (words[word].hard_err == 0) ? OUTCOME_CLEAN : OUTCOME_CORRECTED;
      side.reason  = REASON_NONE;
      side.margin  = MARGIN_W'(words[word].margin);
    end else if (!words[word].candidate) begin
      side.reason = words[word].reason;
    end else if (!words[word].admitted) begin
      side.reason = REASON_NOT_ADMITTED;
    end else begin
      side.err_count = '0;
      case (words[word].job_end)
        JOB_DONE_CORRECTED: begin
          side.outcome   = OUTCOME_CORRECTED;
          side.reason    = REASON_NONE;
          side.err_count = ERRCNT_W'(words[word].soft_err);
        end
        JOB_DONE_FAILED: side.reason = REASON_SOFT_FAILED;
        JOB_DONE_INTEGRITY: side.reason = REASON_INTEGRITY;
        default: side.reason = REASON_EXPIRED;
      endcase
    end
    return side;
  endfunction

  task automatic observe_release();
    int word;
    if (!(rel_valid && rel_ready)) begin
      return;
    end
    word = slot_word[rel.slot[SLOT_W-1:0]];
    if (word < 0) begin
      fail($sformatf("release of free slot %0d", rel.slot));
      return;
    end
    if (words[word].released) begin
      fail($sformatf("word %0d released twice", word));
    end
    if ((stream_words[words[word].stream].size() == 0)
        || (stream_words[words[word].stream][0] != word)) begin
      fail($sformatf("word %0d of stream %0d released out of order", word, words[word].stream));
    end else begin
      void'(stream_words[words[word].stream].pop_front());
    end
    if (words[word].candidate && !words[word].decided) begin
      fail($sformatf("word %0d released before its admission decision", word));
    end
    if (words[word].admitted && (rel.side.reason == REASON_EXPIRED)) begin
      if (words[word].job_end != JOB_OPEN) begin
        fail($sformatf("word %0d expired after its soft units finished", word));
      end
      if (words[word].commit_seen) begin
        fail($sformatf("word %0d expired after its commit", word));
      end
      if (words[word].in_reenc || words[word].in_interp || words[word].in_psel
          || words[word].in_corr) begin
        fail($sformatf("word %0d expired while a soft unit still holds it", word));
      end
    end
    words[word].side = expected_side(word);
    if (rel.side != words[word].side) begin
      fail($sformatf("word %0d sideband %p, expected %p", word, rel.side, words[word].side));
    end
    if (words[word].admitted) begin
      case (rel.side.reason)
        REASON_NONE: corrected_count++;
        REASON_SOFT_FAILED: failed_count++;
        REASON_INTEGRITY: integrity_count++;
        default: expired_count++;
      endcase
      if (rel.side.reason == REASON_NONE) begin
        last_corrected_word = word;
      end
    end
    words[word].released = 1'b1;
  endtask

  task automatic check_completion();
    int          word;
    brc_record_t expected;
    word        = done_word_2;
    done_word_2 = done_word_1;
    done_word_1 = -1;
    if (word < 0) begin
      if (record_valid || final_evt.valid) begin
        fail("record or final event without a finished word");
      end
      return;
    end
    expected = '0;
    expected.stream = STREAM_W'(words[word].stream);
    expected.tag = TAG_W'(words[word].tag);
    expected.outcome = words[word].side.outcome;
    expected.reason = words[word].side.reason;
    expected.path = words[word].side.path;
    expected.err_count = words[word].side.err_count;
    expected.margin = words[word].side.margin;
    expected.erasures = ERASCNT_W'(words[word].rho);
    expected.tv_index  = (words[word].side.path.soft_dec
                          && (words[word].side.outcome == OUTCOME_CORRECTED)) ?
        TV_W'(words[word].soft_tv) : '0;
    expected.soft_engine = words[word].side.path.soft_dec ? 1'(words[word].engine) : 1'b0;
    begin
      time_t age;
      age              = words[word].done_time - words[word].end_stamp;
      expected.latency = LATENCY_W'((age > time_t'(LATENCY_LIMIT)) ? LATENCY_LIMIT : age);
    end
    if (!final_evt.valid || (final_evt.outcome != expected.outcome)
        || (final_evt.reason != expected.reason) || (final_evt.path != expected.path)) begin
      fail($sformatf("final event of word %0d wrong: %p", word, final_evt));
    end
    finals++;
    if (record_valid != !words[word].ok) begin
      fail($sformatf("record valid %0d for word %0d", record_valid, word));
    end
    if (record_valid) begin
      records++;
      if (record != expected) begin
        fail($sformatf("record of word %0d is %p, expected %p", word, record, expected));
      end
    end
  endtask

  task automatic observe_done();
    int word;
    if (!out_done) begin
      return;
    end
    word = slot_word[out_done_slot[SLOT_W-1:0]];
    if ((word < 0) || !words[word].released || words[word].done) begin
      fail($sformatf("last beat of slot %0d, which is not in output", out_done_slot));
      return;
    end
    words[word].done      = 1'b1;
    words[word].done_time = time_now;
    if (check_deadlines && (edge_count > words[word].deadline)) begin
      deadline_misses++;
      fail($sformatf(
           "word %0d (stream %0d, %s) left %0d cycles after its deadline",
           word,
           words[word].stream,
           words[word].side.reason.name(),
           edge_count - words[word].deadline
           ));
    end
    if (words[word].deadline - edge_count < worst_slack) begin
      worst_slack = words[word].deadline - edge_count;
    end
    if (words[word].admitted && (words[word].side.reason == REASON_NONE)) begin
      longint latency;
      latency = edge_count - words[word].end_edge;
      if (latency > soft_latency_max) soft_latency_max = latency;
      if (latency < soft_latency_min) soft_latency_min = latency;
    end
    slot_word[out_done_slot[SLOT_W-1:0]] = -1;
    done_word_1 = word;
  endtask

  // Verdicts in word order, four cycles apart
  int verdict_order[$];
  longint last_verdict;

  task automatic drive_verdicts();
    verdict_valid <= 1'b0;
    if ((verdict_order.size() > 0) && (edge_count + 1 >= last_verdict + VERDICT_GAP)) begin
      int word;
      word = verdict_order[0];
      if (words[word].ended && (words[word].end_edge + HDD_LATENCY <= edge_count + 1)) begin
        void'(verdict_order.pop_front());
        last_verdict = edge_count + 1;
        verdict_valid     <= 1'b1;
        verdict.job       <= '{gen: GEN_W'(words[word].gen), id: JOB_W'(words[word].slot)};
        verdict.ok        <= words[word].ok;
        verdict.reason    <= words[word].reason;
        verdict.err_count <= ERRCNT_W'(words[word].hard_err);
        verdict.erasures  <= ERASCNT_W'(words[word].rho);
        verdict.margin    <= MARGIN_W'(words[word].margin);
        words[word].judged       = 1'b1;
        words[word].verdict_edge = edge_count + 1;
        words[word].verdict_time = time_now + 1'b1;
      end
    end
  endtask

  // Output port model: one word at a time, one beat a cycle
  int               output_busy;
  logic [JOB_W-1:0] output_slot;
  bit               output_stalled;

  task automatic drive_output();
    out_done <= 1'b0;
    if (rel_valid && rel_ready) begin
      output_slot = rel.slot;
      output_busy = (int'(rel.geom.k) + 3) / 4;
    end
    if (output_busy > 0) begin
      output_busy--;
      if (output_busy == 0) begin
        out_done      <= 1'b1;
        out_done_slot <= output_slot;
      end
    end
    rel_ready <= (output_busy == 0) && !output_stalled;
  endtask

  // One queue head per engine and one oldest pending job at a time, the expiry of each job, and
  // the time from each expiry to the end of the job
  bit expire_watch;

  logic [ENTRIES-1:0] queue_head[SOFT_ENGINES];

  for (genvar e = 0; e < SOFT_ENGINES; e++) begin : g_head
    assign queue_head[e] = u_dut.g_soft.u_soft.g_engine[e].u_engine.queue_head_q;
  end

  task automatic observe_order();
    int burst;
    for (int e = 0; e < SOFT_ENGINES; e++) begin
      if ($countones(queue_head[e]) > 1) begin
        fail($sformatf("queue heads %b of engine %0d", queue_head[e], e));
      end
    end
    if ($countones(u_dut.g_soft.u_soft.oldest_q) > 1) begin
      fail($sformatf("oldest pending jobs %b", u_dut.g_soft.u_soft.oldest_q));
    end
    burst = 0;
    for (int e = 0; e < ENTRIES; e++) begin
      brc_job_tag_t job;
      job = u_dut.g_soft.u_soft.info_q[e].job;
      if (u_dut.g_soft.u_soft.expire[e] && (u_dut.g_soft.u_soft.state_q[e] != JOB_FREE)
          && (u_dut.g_soft.u_soft.state_q[e] != JOB_FINAL)) begin
        int word;
        burst++;
        expire_edge[job] = edge_count;
        word = job_word(job);
        if ((word >= 0) && !words[word].expiry_seen) begin
          words[word].expiry_seen = 1'b1;
          words[word].expiry_time = time_now;
          words[word].expiry_edge = edge_count;
        end
        if (expire_watch) begin
          first_expired_word = word;
          expire_watch       = 1'b0;
        end
      end
    end
    if (burst > expire_burst_max) begin
      expire_burst_max  = burst;
      expire_burst_edge = edge_count;
    end
    if (soft_final_valid) begin
      int word;
      word = job_word(soft_final_job);
      if (word >= 0) begin
        words[word].stage      = STAGE_ENDED;
        words[word].final_edge = edge_count;
        foreach (pending_jobs[i]) begin
          if (pending_jobs[i] == word) begin
            pending_jobs.delete(i);
            break;
          end
        end
      end
      if (expire_edge.exists(soft_final_job)) begin
        int span;
        span = int'(edge_count - expire_edge[soft_final_job]);
        if (span > expire_end_max) begin
          expire_end_max = span;
        end
        expire_edge.delete(soft_final_job);
      end
    end
  endtask

  // An engine reads busy only while it holds a job, and reads busy whenever one of its units has
  // held a live job for longer than an expiry takes to end it
  int idle_run[SOFT_ENGINES];
  int held_run[SOFT_ENGINES];

  task automatic observe_busy();
    if ((engine_busy >> SOFT_ENGINES) != '0) begin
      fail($sformatf("busy %b for an engine that is not built", engine_busy));
    end
    for (int e = 0; e < SOFT_ENGINES; e++) begin
      bit holds;
      bit unit_holds;
      holds = 1'b0;
      foreach (pending_jobs[i]) begin
        if ((words[pending_jobs[i]].engine == e) && (words[pending_jobs[i]].stage inside {
            STAGE_REENC, STAGE_READY, STAGE_INTERP, STAGE_CORR, STAGE_COMMIT})) begin
          holds = 1'b1;
        end
      end
      unit_holds = reenc_busy[e] || load_busy[e] || interp_busy[e] || (dec_queue[e].size() > 0)
                   || corr_busy[e];
      idle_run[e] = holds ? 0 : idle_run[e] + 1;
      held_run[e] = (unit_holds && !engine_busy[e]) ? held_run[e] + 1 : 0;
      if (engine_busy[e] && (idle_run[e] > 3)) begin
        fail($sformatf("engine %0d reads busy without a job", e));
      end
      if (held_run[e] > EXPIRE_END_BOUND + 2) begin
        fail($sformatf("engine %0d reads idle while its units hold a job", e));
      end
    end
  endtask

  // Guarded urgency of each stream in the last three cycles, the latest first
  time_t urgency_past[STREAMS][3];

  task automatic note_urgency();
    for (int s = 0; s < STREAMS; s++) begin
      urgency_past[s][2] = urgency_past[s][1];
      urgency_past[s][1] = urgency_past[s][0];
      urgency_past[s][0] = u_dut.urgency_g[s];
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      edge_count++;
      note_urgency();
      observe_order();
      observe_busy();
      if (take_req && !slot_avail) begin
        stall_cycles++;
        run_stall++;
        if (run_stall > max_stall) max_stall = run_stall;
      end else begin
        run_stall = 0;
      end
      check_completion();
      soft_models();
      observe_fits();
      observe_release();
      observe_done();
      drive_verdicts();
      drive_output();
    end else begin
      clear_fits();
    end
  end

  // -------------------------------------------------------------------------
  // Input model

  // Send one word: allocation, beats, end; the verdict follows HDD_LATENCY later
  task automatic ingest_word(int stream, brc_profile_t profile, bit ok, brc_reason_e reason,
                             int rho, plan_e plan, int expect_admit, output int word,
                             input int gap = 0);
    word_t entry;
    time_t call_time;
    call_time = time_now;

    // Give every word its own soft reliabilities, so a job that takes another word's shows
    profile.rel.soft_keep = REL_W'(3 * words.size() + 1);
    profile.rel.soft_fix = REL_W'(5 * words.size() + 2);
    take_desc            <= '0;
    take_desc.stream     <= STREAM_W'(stream);
    take_desc.tag        <= TAG_W'($urandom);
    take_desc.profile_id <= '0;
    take_desc.profile    <= profile;
    take_desc.geom       <= geom_of(profile);
    take_req             <= 1'b1;
    do begin
      @(posedge clk);
    end while (!slot_take);
    take_req <= 1'b0;

    entry = '{
        reason: REASON_NONE,
        plan: PLAN_CORRECT,
        job_end: JOB_OPEN,
        stage: STAGE_NONE,
        side: '0,
        default: '0
    };
    entry.stream = stream;
    entry.slot = int'(slot_tag.id);
    entry.gen = int'(slot_tag.gen);
    entry.tag = int'(slot_desc.tag);
    entry.profile = profile;
    entry.beats = (int'(profile.k) + 3) / 4;
    entry.take_edge = edge_count;
    entry.call_time = call_time;
    entry.ok = ok;
    entry.reason = reason;
    entry.rho = rho;
    entry.hard_err = ok ? $urandom_range(20) : 0;
    entry.margin = ok ? 48 - 2 * entry.hard_err : 0;
    entry.candidate = !ok && (reason == REASON_NONE);
    entry.expect_admit = expect_admit;
    entry.plan = plan;
    entry.soft_err = 1 + $urandom_range(20);
    entry.soft_tv = $urandom_range((1 << TV_W) - 1);
    entry.job_end = JOB_OPEN;
    if (slot_word[entry.slot] >= 0) begin
      fail($sformatf("slot %0d allocated while in use", entry.slot));
    end
    words.push_back(entry);
    word = words.size() - 1;
    slot_word[entry.slot] = word;
    stream_words[stream].push_back(word);

    repeat (int'(geom_of(profile).rows) - 1) @(posedge clk);
    word_end      <= 1'b1;
    word_end_job  <= '{gen: GEN_W'(words[word].gen), id: JOB_W'(words[word].slot)};
    word_end_time <= time_now + 1'b1;
    @(posedge clk);
    word_end <= 1'b0;
    words[word].ended     = 1'b1;
    words[word].end_edge  = edge_count;
    words[word].end_stamp = word_end_time;
    words[word].deadline  = edge_count + longint'(profile.deadline);
    words[word].due       = word_end_time + time_t'(profile.deadline);
    end_lead              = time_gap(call_time, word_end_time) - int'(geom_of(profile).rows);
    verdict_order.push_back(word);
    repeat (gap) @(posedge clk);
  endtask

  // Cycles from the call of ingest_word to the word's end stamp, less its rows, as last measured
  int end_lead;

  // Send one word whose deadline timestamp D is the given TIME, with the lead measured on the
  // last word, which holds while slots are free
  task automatic ingest_due(int stream, brc_profile_t profile, bit ok, int rho, plan_e plan,
                            int expect_admit, time_t due, output int word, input int gap = 0);
    profile.deadline =
        DEADLINE_W'(time_gap(time_now, due) - int'(geom_of(profile).rows) - end_lead);
    ingest_word(stream, profile, ok, REASON_NONE, rho, plan, expect_admit, word, gap);
    if (words[word].due != due) begin
      fail($sformatf(
           "word %0d has its deadline at TIME %0d, planned %0d", word, words[word].due, due));
    end
  endtask

  // Wait until a job reaches a stage or ends
  task automatic wait_stage(int word, stage_e stage);
    while ((words[word].stage < stage) && !words[word].released) @(posedge clk);
  endtask

  // Wait until TIME reaches the given value
  task automatic wait_time(time_t limit);
    while (time_gap(time_now, limit) > 0) @(posedge clk);
  endtask

  function automatic plan_e random_plan();
    int pick;
    pick = $urandom_range(99);
    if (pick < 70) return PLAN_CORRECT;
    if (pick < 82) return PLAN_NO_PASS;
    if (pick < 94) return PLAN_CORR_FAIL;
    return PLAN_INTEGRITY;
  endfunction

  // -------------------------------------------------------------------------
  // Tests

  // Stand-in units slower than the specification's bounds void the admission estimate, so
  // move the estimates that a_finish_bound reads a quarter of the TIME range ahead. The
  // simulator ignores the scope of $assertoff and would switch off every assertion.
  bit slow;

  for (genvar e = 0; e < ENTRIES; e++) begin : g_slow
    always @(posedge slow) begin
      force u_dut.g_soft.u_soft.g_finish[e].estimate = time_now + time_t'(1 << (TIME_W - 2));
    end
  end

  task automatic slow_units();
    slow            = 1'b1;
    finish_check_on = 1'b0;
  endtask

  // Hold one job in brc_corr (or in COMMIT) while later jobs are admitted and fail in brc_psel
  task automatic hold_one(bit in_commit, int later, output int held);
    brc_profile_t profile;
    int           word;
    int           admitted_before;
    profile    = make_profile(64, 48, 4, 200000, 60, 1200, 1'b1);
    reenc_time = 100;
    sel_time   = 60;
    if (in_commit) begin
      commit_hold = '1;
    end else begin
      corr_hold = '1;
    end
    ingest_word(0, profile, 1'b0, REASON_NONE, 0, PLAN_CORRECT, 1, held);
    if (in_commit) begin
      while (!words[held].commit_seen) @(posedge clk);
    end else begin
      while (!words[held].in_corr) @(posedge clk);
    end
    $display("soft_hold: word %0d held in %s at edge %0d", held, in_commit ? "COMMIT" : "CORR",
             edge_count);

    admitted_before = admitted_count;
    for (int i = 0; i < later; i++) begin
      ingest_word(1 + (i % 4), profile, 1'b0, REASON_NONE, 0, PLAN_NO_PASS, 1, word);
      while (!words[word].done) @(posedge clk);
    end
    $display("soft_hold: %0d later jobs admitted and failed in brc_psel, held word %s",
             admitted_count - admitted_before, words[held].done ? "left" : "still held");
    if (words[held].done) begin
      fail("the held job left while it was held");
    end
  endtask

  task automatic test_hold_corr();
    brc_profile_t profile;
    int           held;
    int           behind;
    int           word;
    $display("soft_hold_corr: one job held in brc_corr while later jobs come and go");
    slow_units();
    hold_one(1'b0, 12, held);

    // A later job waits behind the held one, then stream 0 fills the store to its reserve, so
    // the reserve expiry must take the oldest pending job, which is the held one
    profile = make_profile(64, 48, 4, 200000, 60, 1200, 1'b1);
    ingest_word(5, profile, 1'b0, REASON_NONE, 0, PLAN_CORRECT, 1, behind);
    while (!words[behind].in_psel) @(posedge clk);
    first_expired_word = -1;
    expire_watch       = 1'b1;
    while (!words[held].done) begin
      ingest_word(0, profile, 1'b1, REASON_NONE, 0, PLAN_CORRECT, -1, word);
    end
    $display("soft_hold_corr: reserve expiry took word %0d, held word %0d %s, later word %0d %s",
             first_expired_word, held, words[held].side.reason.name(), behind,
             words[behind].done ? words[behind].side.reason.name() : "pending");
    if (first_expired_word != held) begin
      fail($sformatf(
           "reserve expiry took word %0d, the oldest pending job is word %0d",
           first_expired_word,
           held
           ));
    end
    corr_hold = '0;
  endtask

  task automatic test_hold_commit();
    int held;
    int word;
    $display("soft_hold_commit: one job held in COMMIT while later jobs come and go");
    slow_units();
    hold_one(1'b1, 12, held);

    // Release the commit, then two more jobs must pass in order
    commit_hold = '0;
    while (!words[held].done) @(posedge clk);
    $display("soft_hold_commit: held word %0d left %s", held, words[held].side.reason.name());
    if (words[held].side.reason != REASON_NONE) begin
      fail($sformatf("held word %0d ended %s", held, words[held].side.reason.name()));
    end
    for (int i = 0; i < 2; i++) begin
      ingest_word(1 + i, make_profile(64, 48, 4, 200000, 60, 1200, 1'b1), 1'b0, REASON_NONE, 0,
                  PLAN_CORRECT, 1, word, 50);
    end
  endtask

  // Seven pending jobs of one stream (four waiting, two in INTERP, one held in CORR) reach
  // the stream's guarded urgency in the same cycle
  task automatic test_expire_seven();
    brc_profile_t profile;
    int           first;
    int           word;
    int           jobs    [7];
    $display("soft_expire_seven: seven jobs of one stream expire together");
    slow_units();
    profile    = make_profile(64, 48, 4, 20000, 60, 1200, 1'b1);
    reenc_time = 100;
    sel_time   = 60;
    corr_hold  = '1;
    for (int i = 0; i < 7; i++) begin
      ingest_word(3, profile, 1'b0, REASON_NONE, 0, PLAN_CORRECT, 1, jobs[i], 20);
      if (i == 0) begin
        while (!words[jobs[0]].in_corr) @(posedge clk);
      end
      if (i == 1) begin
        while (!words[jobs[1]].started) @(posedge clk);
        // Keep the engines busy from the third job on, so the waiting jobs stay waiting
        interp_extra = 1000000;
      end
      if (i == 2) begin
        while (!words[jobs[2]].started) @(posedge clk);
      end
    end
    first = jobs[0];
    while (!words[jobs[6]].done) @(posedge clk);
    interp_extra = 0;
    corr_hold    = '0;
    $display("soft_expire_seven: %0d jobs expired in one cycle, the last ended %0d cycles after",
             expire_burst_max, expire_end_max);
    foreach (jobs[i]) begin
      if (words[jobs[i]].side.reason != REASON_EXPIRED) begin
        fail($sformatf("word %0d ended %s", jobs[i], words[jobs[i]].side.reason.name()));
      end
    end
    if (expire_burst_max < 7) begin
      fail($sformatf(
           "only %0d jobs expired in one cycle of word %0d's stream", expire_burst_max, first));
    end
  endtask

  // Every soft outcome, and the refusals that the profile and the erasures force
  task automatic test_basic();
    brc_profile_t profile;
    brc_profile_t profile_off;
    plan_e        plans       [4];
    int           word;
    $display("soft_basic: one job of each outcome, then refusals");
    profile     = make_profile(458, 410, 10, 12000, 284, 6316, 1'b1);
    profile_off = make_profile(458, 410, 10, 12000, 284, 6316, 1'b0);
    plans       = '{PLAN_CORRECT, PLAN_NO_PASS, PLAN_CORR_FAIL, PLAN_INTEGRITY};
    foreach (plans[i]) begin
      ingest_word(i, profile, 1'b0, REASON_NONE, i * 3, plans[i], 1, word, 6000);
      $display("soft_basic: word %0d with plan %s", word, plans[i].name());
    end
    ingest_word(7, profile_off, 1'b0, REASON_NONE, 0, PLAN_CORRECT, 0, word, 200);
    ingest_word(7, profile, 1'b0, REASON_NONE, 47, PLAN_CORRECT, 0, word, 200);
    ingest_word(7, profile, 1'b0, REASON_NONE, 46, PLAN_CORRECT, -1, word, 200);
    ingest_word(7, profile, 1'b0, REASON_ERASURES, 60, PLAN_CORRECT, -1, word, 200);
    ingest_word(7, profile, 1'b1, REASON_NONE, 2, PLAN_CORRECT, -1, word, 200);
  endtask

  // One failed word every 5,100 cycles at (458, 410), hard words in between
  task automatic test_dr17(int jobs);
    brc_profile_t profile;
    int           word;
    $display("soft_dr17: %0d failed words 5,100 cycles apart, DEADLINE 8,500", jobs);
    profile = make_profile(458, 410, 10, 8500, 284, 6316, 1'b1);
    check_deadlines = 1'b1;
    for (int i = 0; i < jobs; i++) begin
      longint start;
      start = edge_count;
      ingest_word(i % 4, profile, 1'b0, REASON_NONE, 0, PLAN_CORRECT, 1, word);
      while (edge_count < start + 5100 - 2 * 117) begin
        ingest_word(4 + $urandom_range(27), profile, 1'b1, REASON_NONE, 0, PLAN_CORRECT, -1, word);
      end
      while (edge_count < start + 5100) @(posedge clk);
      $display("soft_dr17: job %0d in at edge %0d, %0d corrected so far", i, start,
               corrected_count);
    end
  endtask

  // One busy stream that never empties, 5% failures
  task automatic test_dr19(int count);
    brc_profile_t profile;
    int           word;
    $display("soft_dr19: %0d words on one stream, DEADLINE 12,000", count);
    profile = make_profile(458, 410, 10, 12000, 284, 6316, 1'b1);
    check_deadlines = 1'b1;
    for (int i = 0; i < count; i++) begin
      bit bad;
      bad = ($urandom_range(99) < 5);
      ingest_word(3, profile, !bad, REASON_NONE, bad ? $urandom_range(3) : 0, random_plan(), -1,
                  word, 40 + $urandom_range(20));
      if ((i + 1) % 500 == 0) begin
        $display("soft_dr19: %0d words in, %0d admitted, %0d corrected, %0d expired, edge %0d",
                 i + 1, admitted_count, corrected_count, expired_count, edge_count);
      end
    end
  endtask

  // (512, 504) with eta 6. First four failed words back to back, with a deadline that the
  // first three jobs meet and the fourth, charged the preparation of the three ahead of it,
  // cannot. Then, with fast selection and re-encoding, three more that pile up in front of
  // brc_corr, and a fourth that arrives while one job is in brc_corr and two in brc_interp, so
  // that only the corrector backlog refuses it. A fifth job is admitted behind them, and a
  // short-deadline word of its stream then leaves it no time after the backlog, so the
  // dispatch test expires it before it starts. Last, a long run of failures with a roomy
  // deadline.
  task automatic test_dr20(int jobs);
    brc_profile_t tight;
    brc_profile_t late;
    brc_profile_t roomy;
    brc_profile_t urgent;
    int           word;
    int           first;
    int           waiter;
    int           budget;
    int           guard;
    int           late_word;
    int           preparation;
    int           backlog_urgency;
    longint       start;

    // Set SOFT_BUDGET to D + C, and the guarded urgency of each word alone in its stream from
    // its last beat: 4,900 for the close words, between the third word's estimate (about 4,400)
    // and the fourth's (about 5,400), and 2,360 for the word behind the corrector backlog,
    // between its own estimate (2,338) and the backlog's (2,376)
    roomy           = make_profile(512, 504, 6, 40000, 0, 0, 1'b1);
    budget          = decision_time(roomy, 0) + correction_time(roomy, 0) + commit_time(roomy) + 4;
    preparation     = 128 + 8 + 1024;
    guard           = 128 + 169;
    backlog_urgency = 2360;
    tight           = make_profile(512, 504, 6, 4900 + 126 + guard, guard, budget, 1'b1);
    late            = make_profile(512, 504, 6, backlog_urgency + 126 + guard, guard, budget, 1'b1);
    roomy           = make_profile(512, 504, 6, 40000, guard, budget, 1'b1);
    urgent          = make_profile(512, 504, 6, 2600, guard, budget, 1'b0);
    check_deadlines = 1'b1;

    $display("soft_dr20: SOFT_BUDGET %0d, four failed words back to back, DEADLINE %0d", budget,
             tight.deadline);
    for (int i = 0; i < 4; i++) begin
      ingest_word(i, tight, 1'b0, REASON_NONE, 0, PLAN_CORRECT, (i < 3) ? 1 : 0, word);
    end
    while (!words[word-1].done) @(posedge clk);
    $display("soft_dr20: %0d admitted, %0d refused, %0d corrected, %0d expired", admitted_count,
             refused_count, corrected_count, expired_count);

    $display("soft_dr20: three failed words, then one behind the corrector backlog");
    sel_time   = 60;
    reenc_time = 100;
    for (int i = 0; i < 3; i++) begin
      ingest_word(8 + i, tight, 1'b0, REASON_NONE, 0, PLAN_CORRECT, 1, word);
      if (i == 0) begin
        first = word;
      end
    end
    start = words[first].end_edge;
    while (edge_count < start + 1100 - 128) @(posedge clk);
    ingest_word(11, late, 1'b0, REASON_NONE, 0, PLAN_CORRECT, 0, late_word);
    ingest_word(12, roomy, 1'b0, REASON_NONE, 0, PLAN_CORRECT, 1, waiter);
    ingest_word(12, urgent, 1'b1, REASON_NONE, 0, PLAN_CORRECT, -1, word);
    while (!words[word].done) @(posedge clk);

    // Check that the word's own preparation and run time fit its urgency
    $display("soft_dr20: word behind the backlog decided at +%0d, own estimate +%0d, Ug +%0d",
             words[late_word].admit_edge - words[late_word].end_edge,
             words[late_word].admit_edge - words[late_word].end_edge + preparation + budget,
             backlog_urgency);
    if (words[late_word].admit_edge + preparation + budget
        > words[late_word].end_edge + backlog_urgency) begin
      fail("dr20: the word's own estimate refuses it, not the corrector backlog");
    end
    $display("soft_dr20: job behind the backlog %s, %s", words[waiter].side.reason.name(),
             words[waiter].started ? "started" : "never started");
    if ((words[waiter].side.reason != REASON_EXPIRED) || words[waiter].started) begin
      fail("dr20: the job behind the backlog must expire before it starts");
    end
    sel_time   = 245;
    reenc_time = 1000;

    $display("soft_dr20: %0d failed words back to back, DEADLINE 40,000", jobs);
    for (int i = 0; i < jobs; i++) begin
      ingest_word(16 + (i % 8), roomy, 1'b0, REASON_NONE, 0, PLAN_CORRECT, -1, word);
    end
  endtask

  // Drive one stage's message to arrive at a sweep of times around the job's expiry
  task automatic test_expiry();
    brc_profile_t profile;
    int           word;
    int           stages  [5];
    string        names   [5];
    $display("soft_expiry: every handoff met by the expiry, with slot reuse");
    slow_units();
    profile = make_profile(64, 48, 4, 4000, 60, 1200, 1'b1);
    stages = '{1, 2, 3, 4, 5};
    names = '{"record", "re-encoding", "dispatch", "decision", "correction"};
    late_messages = 1'b1;
    foreach (stages[s]) begin
      for (int offset = -12; offset <= 6; offset++) begin
        longint guarded;
        int     expired_before;
        expired_before = expired_count;
        forced_stage   = 0;
        ingest_word(s, profile, 1'b0, REASON_NONE, 0, PLAN_CORRECT, 1, word);
        guarded = words[word].deadline - words[word].beats - 60;
        if (stages[s] == 3) begin
          // The dispatch test refuses once the budget no longer fits
          interp_block_until = guarded - 1200 + offset;
        end else begin
          forced_stage = stages[s];
          forced_due   = guarded + offset;
        end
        while (!words[word].done) @(posedge clk);
        interp_block_until = 0;
        if (offset == -12 || offset == 6) begin
          $display("soft_expiry: %s at %0d cycles from the guarded urgency: %s", names[s], offset,
                   words[word].side.reason.name());
        end
        // Let the freed slot come round again under the next words
        repeat (4) begin
          int filler;
          ingest_word(20 + s, profile, 1'b1, REASON_NONE, 0, PLAN_CORRECT, -1, filler);
        end
      end
    end
    forced_stage = 0;
  endtask

  // Failures faster than the engines and a slower engine than the budget assumes
  task automatic test_saturate(int count, int delay);
    brc_profile_t profile;
    int           word;
    $display("soft_saturate: failures every 1,000 cycles, engines %0d cycles slower than planned",
             delay);
    slow_units();
    profile         = make_profile(458, 410, 10, 8500, 284, 6316, 1'b1);
    interp_extra    = delay;
    check_deadlines = 1'b1;
    for (int i = 0; i < count; i++) begin
      ingest_word(i % 8, profile, 1'b0, REASON_NONE, 0, PLAN_CORRECT, -1, word, 1000 - 117);
      if ((i + 1) % 20 == 0) begin
        $display("soft_saturate: %0d failed words in, %0d admitted, %0d corrected, %0d expired",
                 i + 1, admitted_count, corrected_count, expired_count);
      end
    end
  endtask

  // One stream carrying all traffic at full rate, so soft jobs hold the store
  task automatic test_reserve(int count);
    brc_profile_t profile;
    int           word;
    $display("soft_reserve: %0d back-to-back words on one stream", count);
    profile = make_profile(458, 410, 10, 60000, 284, 6316, 1'b1);
    for (int i = 0; i < count; i++) begin
      bit bad;
      bad = ((i % 20) == 5);
      ingest_word(9, profile, !bad, REASON_NONE, 0, PLAN_CORRECT, -1, word);
      if ((i + 1) % 100 == 0) begin
        $display("soft_reserve: %0d words in, %0d admitted, %0d expired, longest wait %0d", i + 1,
                 admitted_count, expired_count, max_stall);
      end
    end
  endtask

  // Four jobs wait behind a held re-encoder, so a fifth failure is refused
  task automatic test_queue_full();
    brc_profile_t profile;
    int           word;
    $display("soft_queue_full: four waiting jobs and a fifth failure");
    slow_units();
    profile    = make_profile(458, 410, 10, 200000, 284, 6316, 1'b1);
    reenc_hold = '1;
    for (int i = 0; i < 4; i++) begin
      ingest_word(i, profile, 1'b0, REASON_NONE, 0, PLAN_CORRECT, 1, word, 100);
    end
    ingest_word(4, profile, 1'b0, REASON_NONE, 0, PLAN_CORRECT, 0, word, 100);
    repeat (400) @(posedge clk);
    reenc_hold = '0;
    ingest_word(5, profile, 1'b1, REASON_NONE, 0, PLAN_CORRECT, -1, word, 100);
  endtask

  // Many streams, two codes, jittered unit times and a stalling output
  task automatic test_random(int count);
    brc_profile_t profiles[2];
    int           word;
    $display("soft_random: %0d words on 32 streams with output backpressure", count);
    slow_units();
    profiles[0] = make_profile(458, 410, 10, 20000, 284, 6316, 1'b1);
    profiles[1] = make_profile(200, 168, 6, 9000, 150, 2500, 1'b1);
    for (int i = 0; i < count; i++) begin
      bit bad;
      int pick;
      pick           = $urandom_range(1);
      bad            = ($urandom_range(99) < 12);
      sel_time       = 150 + $urandom_range(200);
      reenc_time     = 300 + $urandom_range(900);
      corr_time      = 200 + $urandom_range(900);
      interp_extra   = $urandom_range(400);
      handover       = $urandom_range(25);
      output_stalled = ($urandom_range(99) < 30);
      ingest_word($urandom_range(STREAMS - 1), profiles[pick], !bad, (bad && ($urandom_range(9
                  ) == 0)) ? REASON_ERASURES : REASON_NONE, bad ? $urandom_range(12) : 0,
                  random_plan(), -1, word, $urandom_range(80));
      if ((i + 1) % 500 == 0) begin
        $display("soft_random: %0d words in, %0d admitted, %0d corrected, %0d expired, edge %0d",
                 i + 1, admitted_count, corrected_count, expired_count, edge_count);
      end
    end
    output_stalled = 1'b0;
  endtask

  // Reset with soft jobs in every stage, then run the outcome set again
  task automatic test_reset();
    brc_profile_t profile;
    int           word;
    $display("soft_reset: reset with jobs in flight");
    profile = make_profile(458, 410, 10, 20000, 284, 6316, 1'b1);
    for (int i = 0; i < 6; i++) begin
      ingest_word(i, profile, 1'b0, REASON_NONE, 0, PLAN_CORRECT, -1, word, 1500);
    end
    $display("soft_reset: reset at edge %0d, %0d jobs admitted", edge_count, admitted_count);
    @(negedge clk);
    rst_n              = 1'b0;
    take_req           = 1'b0;
    word_end           = 1'b0;
    verdict_valid      = 1'b0;
    rel_ready          = 1'b0;
    out_done           = 1'b0;
    rec_done_valid     = 1'b0;
    reenc_start_ready  = '0;
    reenc_done_valid   = '0;
    interp_load_free   = '0;
    interp_start_ready = '0;
    interp_done_valid  = '0;
    dec_valid          = '0;
    corr_start_ready   = '0;
    corr_result_valid  = '0;
    commit_done_valid  = '0;
    foreach (words[i]) begin
      if (!words[i].done) begin
        words[i].lost = 1'b1;
      end
    end
    foreach (slot_word[i]) slot_word[i] = -1;
    foreach (stream_words[i]) stream_words[i].delete();
    clear_models();
    verdict_order.delete();
    expire_edge.delete();
    output_busy = 0;
    done_word_1 = -1;
    done_word_2 = -1;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    test_basic();
  endtask

  // A word with a short deadline queues behind a pending soft job of its stream. With slow
  // engines the job must expire early enough for that word to leave in time, with fast ones
  // it completes ahead of it.
  task automatic test_behind();
    brc_profile_t relaxed;
    brc_profile_t urgent;
    int           word;
    int           job_word;
    $display("soft_behind: short-deadline words held behind soft jobs");
    slow_units();
    relaxed = make_profile(458, 410, 10, 30000, 284, 6316, 1'b1);
    urgent = make_profile(458, 410, 10, 7000, 284, 6316, 1'b0);
    check_deadlines = 1'b1;
    for (int i = 0; i < 4; i++) begin
      bit slow;
      slow         = (i % 2 == 0);
      interp_extra = slow ? 1000 : 0;
      ingest_word(i, relaxed, 1'b0, REASON_NONE, 0, PLAN_CORRECT, 1, job_word, 1400);
      ingest_word(i, urgent, 1'b1, REASON_NONE, 0, PLAN_CORRECT, -1, word);
      while (!words[word].done) @(posedge clk);
      $display("soft_behind: %s engines, job %s, urgent word left %0d cycles before its deadline",
               slow ? "slow" : "fast", words[job_word].side.reason.name(),
               words[word].deadline - edge_count);
      if (words[job_word].side.reason != (slow ? REASON_EXPIRED : REASON_NONE)) begin
        fail($sformatf("job of word %0d ended %s", job_word, words[job_word].side.reason.name()));
      end
    end
  endtask

  // A lone job at (458, 410) with SOFT_BUDGET 0 is charged the specification's D + C, so it is
  // admitted exactly when TIME + R + (n - k) + 1,024 + D + C is not later than Ug - 3, with
  // TIME of the decision cycle and Ug of the cycle before it
  task automatic test_admit_bound();
    brc_profile_t profile;
    int           word;
    int           prep_run;
    int           offset;
    $display("soft_admit_bound: lone jobs at (458, 410), SOFT_BUDGET 0, decided against Ug - 3");
    profile  = make_profile(458, 410, 10, 60000, 284, 0, 1'b1);
    prep_run = spec_prep(profile) + spec_run(profile, 0);
    $display("soft_admit_bound: D + C %0d, T_corr %0d, E_prep - TIME %0d", spec_own(profile, 0),
             spec_corr_time(profile, 0), prep_run);

    // Measure Ug - TIME at the decision against DEADLINE
    ingest_word(0, profile, 1'b0, REASON_NONE, 0, PLAN_CORRECT, 1, word);
    while (!words[word].done) @(posedge clk);
    offset = time_gap(words[word].decide_time, words[word].decide_ug) - int'(profile.deadline);
    $display("soft_admit_bound: Ug - TIME at the decision is DEADLINE %0d", offset);

    // Ask for a margin, then check the decision against the margin that the word had
    admit_at_margins(profile, prep_run, offset, 1, '{-20, 10, 50, 90});

    // Repeat at the boundary with SOFT_BUDGET 7,000, above D + C, so that S is the budget
    profile.soft_budget = BUDGET_W'(7000);
    prep_run = spec_prep(profile) + spec_run(profile, 0);
    $display("soft_admit_bound: SOFT_BUDGET 7,000, E_prep - TIME %0d", prep_run);
    admit_at_margins(profile, prep_run, offset, 5, '{-4, -3, -1, 0});
  endtask

  // Lone words on streams from first on, each with DEADLINE set for its margin against Ug - 3,
  // and each admitted exactly when the margin it had at its decision is not negative
  task automatic admit_at_margins(brc_profile_t profile, int prep_run, int offset, int first,
                                  int margins[4]);
    foreach (margins[i]) begin
      int word;
      int margin;
      profile.deadline = DEADLINE_W'(prep_run + margins[i] + REACH_LEAD - offset);
      ingest_word(first + i, profile, 1'b0, REASON_NONE, 0, PLAN_CORRECT, -1, word);
      while (!words[word].done) @(posedge clk);
      margin = admit_margin(word, prep_run);
      $display("soft_admit_bound: Ug - 3 - E %0d, admitted %0d, estimate - TIME %0d", margin,
               words[word].admitted, time_gap(words[word].decide_time, words[word].decide_estimate
               ));
      if (words[word].admitted != (margin >= 0)) begin
        fail($sformatf(
             "word %0d admitted %0d with Ug - 3 - E = %0d", word, words[word].admitted, margin));
      end
    end
  endtask

  // Room that a lone word had at its decision, Ug - 3 - E_prep
  function automatic int admit_margin(int word, int prep_run);
    return time_gap(words[word].decide_time + time_t'(prep_run),
                    words[word].decide_ug - time_t'(REACH_LEAD));
  endfunction

  // Two failed words of a short code, verdicts four cycles apart, on an idle scheduler. The
  // second job is charged from the end of the first job's preparation, so its estimate is at
  // least that end plus the first job's charge plus its own run time.
  task automatic test_close_pair();
    brc_profile_t roomy;
    brc_profile_t tight;
    int           word;
    int           first;
    int           second;
    int           least;
    int           offset;
    $display("soft_close_pair: two failed (12, 8) words with verdicts four cycles apart");
    roomy    = make_profile(12, 8, 4, 200000, 172, 0, 1'b1);
    sel_time = 4 + 2 + 3 + 24;
    least    = spec_prep(roomy) + spec_charge(roomy, 0) + spec_run(roomy, 0);

    // Measure Ug - TIME at the decision against DEADLINE
    ingest_word(0, roomy, 1'b0, REASON_NONE, 0, PLAN_CORRECT, 1, word);
    while (!words[word].done) @(posedge clk);
    offset = time_gap(words[word].decide_time, words[word].decide_ug) - int'(roomy.deadline);

    // Give the second word Ug 1,600 after its decision, short of the estimate that it needs
    tight = roomy;
    tight.deadline = DEADLINE_W'(1600 - offset);
    ingest_word(1, roomy, 1'b0, REASON_NONE, 0, PLAN_CORRECT, 1, first);
    ingest_word(2, tight, 1'b0, REASON_NONE, 0, PLAN_CORRECT, 0, second);
    while (!words[second].done) @(posedge clk);
    $display("soft_close_pair: Ug +%0d, estimate +%0d, needed +%0d: admitted %0d, %s", time_gap(
             words[second].decide_time, words[second].decide_ug), time_gap(
             words[second].decide_time, words[second].decide_estimate), least - time_gap(
             words[first].decide_time, words[second].decide_time), words[second].admitted,
             words[second].side.reason.name());
    while (!words[first].done) @(posedge clk);

    // Run a second pair with roomy deadlines, so that a_finish_bound sees the second job end
    ingest_word(3, roomy, 1'b0, REASON_NONE, 0, PLAN_CORRECT, 1, first);
    ingest_word(4, roomy, 1'b0, REASON_NONE, 0, PLAN_CORRECT, 1, second);
    while (!words[second].decided) @(posedge clk);
    $display("soft_close_pair: decisions at TIME %0d and %0d, estimates +%0d and +%0d",
             words[first].decide_time, words[second].decide_time, time_gap(
             words[first].decide_time, words[first].decide_estimate), time_gap(
             words[first].decide_time, words[second].decide_estimate));
    $display("soft_close_pair: second estimate must be at least +%0d from the first decision",
             least);
    if (time_gap(words[first].decide_time, words[second].decide_estimate) < least) begin
      fail("close_pair: the second estimate leaves out the first job's preparation");
    end
  endtask

  // One job whose result arrives a few cycles before TIME reaches Ug. The specification expires
  // a job in the cycle in which TIME reaches Ug - 3, with Ug of two cycles earlier, and a result
  // that arrives in that cycle is not committed. Results up to Ug - 4 commit.
  task automatic test_reach_edge();
    brc_profile_t profile;
    int           word;
    $display("soft_reach_edge: results just before TIME reaches Ug");
    slow_units();
    profile = make_profile(64, 48, 4, 4000, 60, 1200, 1'b1);
    for (int lead = 6; lead >= 1; lead--) begin
      longint ug_edge;
      int     room;
      bit     expect_expired;
      ingest_word(lead, profile, 1'b0, REASON_NONE, 0, PLAN_CORRECT, 1, word);
      while (!words[word].decided) @(posedge clk);
      ug_edge = edge_count + longint'(time_gap(time_now, u_dut.urgency_g[lead]));
      forced_stage = 5;
      forced_due = ug_edge - lead;
      while (!words[word].done) @(posedge clk);
      forced_stage = 0;
      room = time_gap(words[word].result_time, words[word].result_ug);
      expect_expired = !words[word].result_seen || (room <= REACH_LEAD);
      $display("soft_reach_edge: result at Ug - %0d, word %0d %s, expected %s", room, word,
               words[word].side.reason.name(), expect_expired ? "expired" : "committed");
      if ((words[word].side.reason == REASON_EXPIRED) != expect_expired) begin
        fail($sformatf(
             "word %0d ended %s with its result %0d cycles before Ug",
             word,
             words[word].side.reason.name(),
             room
             ));
      end
    end
  endtask

  // At (512, 504) with eta 6 the corrector bound C exceeds the decision bound D, so a corrector
  // backlog can refuse a waiting job that its own run time would let through. One job starts
  // alone, a second waits behind it, and a hard word with a short deadline then joins the second
  // job's stream and sets its Ug. When brc_interp frees up, the second job starts only if
  // K + C <= Ug - 3, with K = start of the first job + D + C.
  task automatic test_dispatch_corr();
    brc_profile_t roomy;
    brc_profile_t urgent;
    int           guard;
    int           own;
    int           corr;
    int           run;
    int           out_beats;
    int           lag;
    int           margins   [4];
    bit           reached   [int];
    $display("soft_dispatch_corr: waiting jobs at the corrector half of the dispatch test");
    guard           = 128 + 169;
    roomy           = make_profile(512, 504, 6, 40000, guard, 0, 1'b1);
    own             = spec_own(roomy, 0);
    corr            = spec_corr_time(roomy, 0) + 4;
    run             = spec_run(roomy, 0);
    out_beats       = ceil_div(504, 4);
    lag             = int'(geom_of(roomy).rows) + 1;
    sel_time        = 60;
    reenc_time      = 100;
    check_deadlines = 1'b1;
    $display("soft_dispatch_corr: D + C %0d, C %0d, S %0d", own, corr, run);

    // Start far below the bound, which also measures the time from a word's take to its end
    margins = '{-40, -1, 0, 1};
    foreach (margins[i]) begin
      int    ahead;
      int    waiter;
      int    word;
      time_t backlog;
      time_t called;
      time_t urgency;
      time_t word_urgency;
      time_t scheduler_urgency;
      time_t free_time;
      int    deadline;
      int    margin;
      int    time_margin;
      bit    expect_start;
      bit    early;

      // Admit the job ahead and the waiting job, each alone in a fresh stream
      ingest_word(2 * i, roomy, 1'b0, REASON_NONE, 0, PLAN_CORRECT, 1, ahead);
      ingest_word(2 * i + 1, roomy, 1'b0, REASON_NONE, 0, PLAN_CORRECT, 1, waiter);
      while (!words[ahead].started) @(posedge clk);
      backlog  = words[ahead].start_time + time_t'(own + corr);

      // Add the short-deadline word so that Ug - 3 = K + C - margin
      called   = time_now;
      deadline = time_gap(called, backlog) - margins[i] + REACH_LEAD + 2 * out_beats + guard - lag;
      urgent   = make_profile(512, 504, 6, deadline, guard, 0, 1'b0);
      ingest_word(2 * i + 1, urgent, 1'b1, REASON_NONE, 0, PLAN_CORRECT, -1, word);
      lag = time_gap(called, words[word].end_stamp);
      if (!words[waiter].decided || !words[waiter].admitted) begin
        fail($sformatf("dispatch_corr: word %0d was not admitted ahead of the urgent word", waiter
             ));
      end

      // Take Ug of the stream from its two words, none of which has left
      urgency      = words[waiter].end_stamp + time_t'(int'(roomy.deadline) - out_beats - guard);
      word_urgency = words[word].end_stamp + time_t'(deadline - 2 * out_beats - guard);
      if (time_gap(urgency, word_urgency) < 0) begin
        urgency = word_urgency;
      end
      margin = time_gap(urgency - time_t'(REACH_LEAD), backlog);
      reached[margin] = 1'b1;
      expect_start = (margin <= 0);

      // Note the scheduler's Ug once the word has joined, for the log only
      repeat (16) @(posedge clk);
      scheduler_urgency = u_dut.urgency_g[2*i+1];

      // Wait until brc_interp can take a job, with no expiry while it holds the job ahead
      early = 1'b0;
      while (!interp_start_ready[words[waiter].engine]) begin
        early |= words[waiter].released && words[ahead].in_interp;
        @(posedge clk);
      end
      if (early) begin
        fail($sformatf("dispatch_corr: word %0d expired while brc_interp held the job ahead", waiter
             ));
      end
      free_time   = time_now;
      time_margin = time_gap(urgency - time_t'(REACH_LEAD), free_time + time_t'(run));
      $display("soft_dispatch_corr: word %0d, K + C - (Ug - 3) %0d, TIME + S - (Ug - 3) %0d",
               waiter, margin, time_margin);
      $display("soft_dispatch_corr: Ug %0d, scheduler's Ug %0d", urgency, scheduler_urgency);
      if (time_margin > -100) begin
        fail($sformatf("dispatch_corr: TIME + S is only %0d below Ug - 3", -time_margin));
      end

      // Check the outcome against the corrector half of the rule
      while (!words[word].done || !words[ahead].done) @(posedge clk);
      $display("soft_dispatch_corr: word %0d %s, %s, expected %s", waiter,
               words[waiter].started ? "started" : "never started",
               words[waiter].side.reason.name(), expect_start ? "start" : "expiry before start");
      if (expect_start) begin
        if (!words[waiter].started || (words[waiter].side.reason != REASON_NONE)) begin
          fail($sformatf(
               "dispatch_corr: word %0d with K + C - (Ug - 3) = %0d must start and be corrected",
               waiter,
               margin
               ));
        end
      end else if (words[waiter].started || (words[waiter].side.reason != REASON_EXPIRED)) begin
        fail($sformatf(
             "dispatch_corr: word %0d with K + C - (Ug - 3) = %0d must expire before it starts",
             waiter,
             margin
             ));
      end
      if (words[ahead].side.reason != REASON_NONE) begin
        fail($sformatf(
             "dispatch_corr: job ahead, word %0d, ended %s", ahead, words[ahead].side.reason.name()
             ));
      end
    end

    // Require the three cases at the boundary
    for (int margin = -1; margin <= 1; margin++) begin
      if (!reached.exists(margin)) begin
        fail($sformatf(
             "dispatch_corr: no job met the dispatch test at K + C - (Ug - 3) = %0d", margin));
      end
    end
    sel_time   = 245;
    reenc_time = 1000;
  endtask

  // -------------------------------------------------------------------------
  // Tests of the second engine

  // Send a failed word so that its admission is decided at about the given TIME, with the
  // profile's deadline or with its deadline timestamp at due
  task automatic ingest_decided(int stream, brc_profile_t profile, int rho, int expect_admit,
                                time_t decide, output int word, input bit timed = 1'b0,
                                input time_t due = '0);
    int lead;
    lead = int'(geom_of(profile).rows) + end_lead + HDD_LATENCY + DECIDE_AFTER_VERDICT;
    wait_time(decide - time_t'(lead));
    if (timed) begin
      ingest_due(stream, profile, 1'b0, rho, PLAN_CORRECT, expect_admit, due, word);
    end else begin
      ingest_word(stream, profile, 1'b0, REASON_NONE, rho, PLAN_CORRECT, expect_admit, word);
    end
  endtask

  // Deadline timestamp that puts Ug - 3 of a word alone in its stream at the given TIME
  function automatic time_t lone_due(brc_profile_t profile, time_t reach, int backlog = 0);
    return reach + time_t'(REACH_LEAD + backlog + (int'(profile.k) + 3) / 4
                           + int'(profile.expire_guard));
  endfunction

  task automatic expect_engine(string test, int word, int engine);
    while (!words[word].decided) @(posedge clk);
    $display("%s: word %0d decided at TIME %0d, estimates +%0d and +%0d, bound to engine %0d",
             test, word, words[word].decide_time, words[word].estimate[0],
             words[word].estimate[SOFT_ENGINES-1], words[word].engine);
    if (!words[word].admitted) begin
      fail($sformatf("%s: word %0d was not admitted", test, word));
    end else if (words[word].engine != engine) begin
      fail($sformatf(
           "%s: word %0d bound to engine %0d, expected engine %0d",
           test,
           word,
           words[word].engine,
           engine
           ));
    end
  endtask

  task automatic expect_corrected(string test, int word);
    while (!words[word].released) @(posedge clk);
    $display("%s: word %0d left %s, finished at TIME %0d", test, word,
             words[word].side.reason.name(), words[word].finish_time);
    if (words[word].side.reason != REASON_NONE) begin
      fail($sformatf("%s: word %0d ended %s", test, word, words[word].side.reason.name()));
    end
  endtask

  // DR-35 at (512, 464), eta 10. Engine 0 interpolates a long job (rho 0) and leaves it about
  // 256 cycles after the new job's decision. Engine 1's corrector holds a short job (rho 46)
  // with a second one decided behind it. The units take the specification's bounds, so engine
  // 0's estimate for a new short job is about 150 cycles earlier than engine 1's, and its Ug - 3
  // lies between the two. It must be bound to engine 0 and finish within that estimate.
  task automatic test_bind_corr();
    brc_profile_t roomy;
    int           long_job;
    int           first;
    int           second;
    int           word;
    int           short_corr;
    time_t        start;
    time_t        engine0;
    time_t        engine1;
    time_t        first_decide;
    time_t        reach;
    $display("soft_bind_corr: a long job on engine 0, two short jobs at engine 1's corrector");
    roomy      = make_profile(512, 464, 10, 40000, 300, 0, 1'b1);
    worst_case = 1'b1;
    sel_time   = 60;
    reenc_time = 100;
    short_corr = spec_corr(roomy, 46);
    $display("soft_bind_corr: rho 0: J %0d, D %0d, C %0d; rho 46: J %0d, D %0d, C %0d, S %0d",
             spec_interval(roomy, 0), spec_decision(roomy, 0), spec_corr(roomy, 0), spec_interval(
             roomy, 46), spec_decision(roomy, 46), short_corr, spec_run(roomy, 46));

    ingest_word(0, roomy, 1'b0, REASON_NONE, 0, PLAN_CORRECT, 1, long_job);
    expect_engine("soft_bind_corr", long_job, 0);
    wait_stage(long_job, STAGE_INTERP);
    start = words[long_job].start_time;

    // Engine 0's corrector bound for a new short job, and the short jobs timed so that engine 1's
    // is 150 cycles later, the first entering brc_corr at about K_1 - 2 C. A job starts in
    // brc_interp about 10 cycles after its re-encoding from its decision.
    engine0 = start + time_t'(spec_own(roomy, 0) + short_corr);
    first_decide = engine0 + time_t'(150 - 3 * short_corr) -
        time_t'(spec_decision(roomy, 46) + reenc_time + 10);
    ingest_decided(1, roomy, 46, 1, first_decide, first);
    expect_engine("soft_bind_corr", first, 1);
    ingest_decided(2, roomy, 46, 1, words[first].decide_time + 300, second);
    expect_engine("soft_bind_corr", second, 1);
    wait_stage(first, STAGE_CORR);
    engine1 = words[first].corr_time + time_t'(3 * short_corr);
    reach   = engine0 + time_t'(time_gap(engine0, engine1) / 2);
    $display(
        "soft_bind_corr: planned finish on engine 0 at TIME %0d, on engine 1 at %0d, Ug - 3 %0d",
        engine0, engine1, reach);
    if (time_gap(engine0, engine1) < 4 * ESTIMATE_SLACK) begin
      fail("soft_bind_corr: the estimates of the two engines are too close to tell apart");
    end

    // Decide the new job 256 cycles before engine 0's interpolators are free
    ingest_decided(3, roomy, 46, 1, start + time_t'(spec_interval(roomy, 0) - 25 - 256), word, 1'b1,
                   lone_due(roomy, reach));
    expect_engine("soft_bind_corr", word, 0);
    $display("soft_bind_corr: at the decision the long job was in %s, the short jobs in %s and %s",
             words[long_job].stage.name(), words[first].stage.name(), words[second].stage.name());
    expect_corrected("soft_bind_corr", word);
    if (time_gap(words[word].finish_time, reach) < 0) begin
      fail("soft_bind_corr: the new job finished after Ug - 3");
    end
    expect_corrected("soft_bind_corr", long_job);
    expect_corrected("soft_bind_corr", first);
    expect_corrected("soft_bind_corr", second);
  endtask

  // DR-35 with both interpolators idle: engine 0's corrector holds one job and has a second
  // decided behind it, and engine 1 is idle, so the new job must go to engine 1
  task automatic test_bind_idle();
    brc_profile_t roomy;
    int           first;
    int           second;
    int           word;
    $display("soft_bind_idle: engine 0's corrector two jobs deep, engine 1 idle");
    roomy      = make_profile(512, 464, 10, 40000, 300, 0, 1'b1);
    worst_case = 1'b1;
    sel_time   = 60;
    reenc_time = 100;
    ingest_word(0, roomy, 1'b0, REASON_NONE, 46, PLAN_CORRECT, 1, first);
    expect_engine("soft_bind_idle", first, 0);
    wait_stage(first, STAGE_CORR);

    // The second job's estimate is E_prep on both engines, so it goes to engine 0
    ingest_decided(1, roomy, 46, 1, words[first].corr_time + 50, second);
    expect_engine("soft_bind_idle", second, 0);
    wait_stage(second, STAGE_INTERP);
    repeat (spec_decision(roomy, 46) + 20) @(posedge clk);
    if ((words[second].stage != STAGE_INTERP) || (words[first].stage != STAGE_CORR)) begin
      fail("soft_bind_idle: engine 0 does not hold one job in brc_corr and one decided");
    end

    ingest_decided(2, roomy, 46, 1, time_now + 200, word);
    expect_engine("soft_bind_idle", word, 1);
    $display("soft_bind_idle: at the decision the jobs on engine 0 were %s and %s",
             words[first].stage.name(), words[second].stage.name());
    expect_corrected("soft_bind_idle", word);
    expect_corrected("soft_bind_idle", first);
    expect_corrected("soft_bind_idle", second);
  endtask

  // Equal estimates bind to engine 0: both engines idle, engine 0 busy in brc_corr, and both
  // busy in brc_corr, each with E_prep well above the other terms
  task automatic test_bind_tie();
    brc_profile_t roomy;
    int           word;
    int           ahead;
    int           other;
    $display("soft_bind_tie: equal estimates with the engines idle and busy");
    roomy      = make_profile(512, 464, 10, 40000, 300, 0, 1'b1);
    worst_case = 1'b1;
    sel_time   = 60;
    reenc_time = 100;

    ingest_word(0, roomy, 1'b0, REASON_NONE, 46, PLAN_CORRECT, 1, ahead);
    expect_engine("soft_bind_tie", ahead, 0);
    wait_stage(ahead, STAGE_CORR);
    ingest_decided(1, roomy, 46, 1, words[ahead].corr_time + 50, word);
    expect_engine("soft_bind_tie", word, 0);
    expect_corrected("soft_bind_tie", word);

    // One job on each engine, the second bound to engine 1 because the first waits on engine 0
    reenc_hold = '1;
    ingest_word(2, roomy, 1'b0, REASON_NONE, 46, PLAN_CORRECT, 1, ahead);
    ingest_word(3, roomy, 1'b0, REASON_NONE, 46, PLAN_CORRECT, 1, other);
    expect_engine("soft_bind_tie", ahead, 0);
    expect_engine("soft_bind_tie", other, 1);
    reenc_hold = '0;
    wait_stage(ahead, STAGE_CORR);
    wait_stage(other, STAGE_CORR);
    ingest_decided(4, roomy, 46, 1, words[other].corr_time + 50, word);
    expect_engine("soft_bind_tie", word, 0);
    expect_corrected("soft_bind_tie", word);
  endtask

  // Ten pending jobs of one stream, four waiting and on each engine two in INTERP and one held
  // in CORR, expire in one cycle t. The last ends by t + 11, every abort goes to the job's own
  // engine, and every word is final by t + 12.
  task automatic test_expire_ten();
    brc_profile_t profile;
    int           word;
    int           jobs     [           $];
    int           in_corr  [SOFT_ENGINES];
    int           in_interp[SOFT_ENGINES];
    int           waiting;
    int           last_end;
    longint       burst;
    last_end = 0;
    $display("soft_expire_ten: ten jobs of one stream expire together");
    slow_units();
    profile    = make_profile(64, 48, 4, 20000, 60, 1200, 1'b1);
    reenc_time = 100;
    sel_time   = 60;
    corr_hold  = '1;

    // Add jobs until every engine holds one in CORR and two in INTERP and four wait
    for (int attempt = 0; attempt < 16; attempt++) begin
      ingest_word(3, profile, 1'b0, REASON_NONE, 0, PLAN_CORRECT, -1, word, 20);
      while (!words[word].decided) @(posedge clk);
      if (words[word].admitted) begin
        jobs.push_back(word);
      end
      repeat (200) @(posedge clk);
      waiting = 0;
      foreach (in_corr[e]) begin
        in_corr[e]   = 0;
        in_interp[e] = 0;
      end
      foreach (jobs[i]) begin
        case (words[jobs[i]].stage)
          STAGE_CORR: in_corr[words[jobs[i]].engine]++;
          STAGE_INTERP: in_interp[words[jobs[i]].engine]++;
          default: waiting++;
        endcase
      end
      // Keep the interpolators of an engine busy from its second job in INTERP on, so that
      // its waiting jobs stay waiting
      foreach (in_corr[e]) begin
        if ((in_corr[e] == 1) && (in_interp[e] >= 1)) begin
          interp_keep[e] = 1'b1;
        end
      end
      $display(
          "soft_expire_ten: %0d jobs, engine 0 %0d in CORR %0d in INTERP, engine %0d %0d and %0d, %0d waiting",
          jobs.size(), in_corr[0], in_interp[0], SOFT_ENGINES - 1, in_corr[SOFT_ENGINES-1],
          in_interp[SOFT_ENGINES-1], waiting);
      if ((jobs.size() == 4 + 3 * SOFT_ENGINES) && (waiting == 4)) begin
        break;
      end
    end
    if ((jobs.size() != 4 + 3 * SOFT_ENGINES) || (waiting != 4) || !(&interp_keep)) begin
      fail("soft_expire_ten: the pending jobs did not reach four waiting and three per engine");
    end

    // Wait for the expiry, then check every job's end and final state against it
    while (!words[jobs[0]].expiry_seen) @(posedge clk);
    burst = words[jobs[0]].expiry_edge;
    while (edge_count < burst + EXPIRE_END_BOUND + 1) @(posedge clk);
    foreach (jobs[i]) begin
      int slot;
      slot = words[jobs[i]].slot;
      if (!words[jobs[i]].expiry_seen || (words[jobs[i]].expiry_edge != burst)) begin
        fail($sformatf(
             "soft_expire_ten: word %0d (%s) expired at edge %0d, the others at %0d",
             jobs[i],
             words[jobs[i]].stage.name(),
             words[jobs[i]].expiry_edge,
             burst
             ));
      end
      if (words[jobs[i]].stage != STAGE_ENDED) begin
        fail($sformatf(
             "soft_expire_ten: word %0d has not ended by t + %0d", jobs[i], EXPIRE_END_BOUND));
      end else if (int'(words[jobs[i]].final_edge - burst) > last_end) begin
        last_end = int'(words[jobs[i]].final_edge - burst);
      end
      if (u_dut.u_table.state_q[slot] != JOB_FINAL) begin
        fail($sformatf(
             "soft_expire_ten: word %0d is not final at t + %0d", jobs[i], EXPIRE_END_BOUND + 1));
      end
    end
    interp_keep = '0;
    corr_hold   = '0;
    while (!words[jobs[jobs.size()-1]].done) @(posedge clk);
    $display(
        "soft_expire_ten: %0d jobs expired in one cycle, the last ended at t + %0d, aborts %0d",
        expire_burst_max, last_end, abort_count);
    foreach (jobs[i]) begin
      if (words[jobs[i]].side.reason != REASON_EXPIRED) begin
        fail($sformatf("word %0d ended %s", jobs[i], words[jobs[i]].side.reason.name()));
      end
    end
    if (expire_burst_max < jobs.size()) begin
      fail($sformatf("only %0d jobs expired in one cycle", expire_burst_max));
    end
  endtask

  // Two jobs, one on each engine, with their re-encoders started in the same cycle, so that
  // both engines' messages and grants fall in the same cycles
  task automatic test_same_cycle();
    brc_profile_t profile;
    int           first;
    int           second;
    $display("soft_same_cycle: both engines' decisions, results, grants and commit ends at once");
    profile    = make_profile(64, 48, 4, 40000, 60, 0, 1'b1);
    sel_time   = 60;
    reenc_time = 100;
    corr_time  = 300;
    reenc_hold = '1;
    ingest_word(0, profile, 1'b0, REASON_NONE, 0, PLAN_CORRECT, 1, first);
    ingest_word(1, profile, 1'b0, REASON_NONE, 0, PLAN_CORRECT, 1, second);
    expect_engine("soft_same_cycle", first, 0);
    expect_engine("soft_same_cycle", second, 1);
    repeat (100) @(posedge clk);
    reenc_hold = '0;
    expect_corrected("soft_same_cycle", first);
    expect_corrected("soft_same_cycle", second);
    $display(
        "soft_same_cycle: cycles with both engines: %0d re-encoding ends, %0d starts in brc_interp, %0d decisions, %0d results, %0d grants, %0d commit ends",
        both_reenc_done, both_interp_start, both_decisions, both_results, both_grants,
        both_commit_ends);
    if ((both_reenc_done == 0) || (both_interp_start == 0) || (both_decisions == 0)
        || (both_results == 0) || (both_grants == 0) || (both_commit_ends == 0)) begin
      fail("soft_same_cycle: some message never came from both engines in one cycle");
    end
    if (words[first].final_edge == words[second].final_edge) begin
      fail("soft_same_cycle: two jobs ended in one cycle");
    end
  endtask

  // DR-36. Lone jobs with SOFT_BUDGET 0 are charged D + C with
  // J = (N + G - 1) max(d, ceil(n/18)) + 25 and D = J - 9 + ceil(n/18), and admitted exactly when
  // E_prep is not later than Ug - 3. At (512, 464) with rho 46 (N = 2, G = 1) the root counter's
  // pace sets every iteration. At (16, 8) with rho 4 (N = 4, G = 2) the iteration length d does.
  task automatic test_admit_bound_n2();
    admit_boundary("soft_admit_bound_n2", make_profile(512, 464, 10, 40000, 300, 0, 1'b1), 46);
  endtask

  task automatic test_admit_bound_short();
    admit_boundary("soft_admit_bound_short", make_profile(16, 8, 4, 40000, 176, 0, 1'b1), 4);
  endtask

  task automatic admit_boundary(string test, brc_profile_t profile, int rho);
    int word;
    int lead;
    int prep_run;
    int margins  [5];
    bit reached  [int];
    $display("%s: lone jobs at (%0d, %0d) with rho %0d, SOFT_BUDGET 0", test, profile.n, profile.k,
             rho);
    worst_case = 1'b1;
    sel_time   = 60;
    reenc_time = 100;
    prep_run   = spec_prep(profile) + spec_run(profile, rho);
    $display("%s: J %0d, D %0d, C %0d, E_prep - TIME %0d", test, spec_interval(profile, rho),
             spec_decision(profile, rho), spec_corr(profile, rho), prep_run);

    // Measure the cycles from a word's end to its decision
    ingest_word(0, profile, 1'b0, REASON_NONE, rho, PLAN_CORRECT, 1, word);
    while (!words[word].done) @(posedge clk);
    lead = time_gap(words[word].end_stamp, words[word].decide_time);

    margins = '{-30, -1, 0, 1, 30};
    foreach (margins[i]) begin
      time_t reach;
      reach = time_now +
          time_t'(int'(geom_of(profile).rows) + end_lead + lead + prep_run + margins[i]);
      ingest_due(1 + i, profile, 1'b0, rho, PLAN_CORRECT, -1, lone_due(profile, reach), word);
      while (!words[word].done) @(posedge clk);
      reached[words[word].room] = 1'b1;
      $display("%s: Ug - 3 - E %0d, admitted %0d, %s", test, words[word].room,
               words[word].admitted, words[word].side.reason.name());
      if (words[word].admitted != (words[word].room >= 0)) begin
        fail($sformatf(
             "%s: word %0d admitted %0d with Ug - 3 - E = %0d",
             test,
             word,
             words[word].admitted,
             words[word].room
             ));
      end
      if (words[word].admitted && (words[word].side.reason != REASON_NONE)) begin
        fail($sformatf("%s: admitted word %0d ended %s", test, word, words[word].side.reason.name()
             ));
      end
    end
    if (!reached.exists(-1) || !reached.exists(0)) begin
      fail($sformatf("%s: no word met the admission test at Ug - 3 - E = -1 and 0", test));
    end
  endtask

  // Sum of the beats of the streams other than s that the output serves before a stream whose
  // urgency would be the given one
  function automatic int backlog_before(int stream, time_t urgency);
    time_t other;
    int    beats;
    beats = 0;
    for (int t = 0; t < STREAMS; t++) begin
      if ((t != stream) && model_urgency(t, 1'b0, other)) begin
        if ((time_gap(urgency, other) < 0) || ((other == urgency) && (t < stream))) begin
          beats += model_remaining(t);
        end
      end
    end
    return beats;
  endfunction

  // DR-37. Soft jobs of streams 1 and 2 are held in the engines while the output is stalled, so
  // that three long words of stream 3, whose urgency is the earliest, stay keyed and unreleased.
  // A hard word behind each job sets its stream's Ug, stream 1 first, so that both jobs reach
  // Ug - 3 - X at the same TIME, X_1 being stream 3's beats and X_2 those of streams 1 and 3.
  // Both must expire at exactly that TIME. Then lone candidates of streams served after all
  // these are admitted only when E_prep <= Ug - 3 - X.
  task automatic test_backlog();
    brc_profile_t soft_profile;
    brc_profile_t long_hard;
    brc_profile_t far_hard;
    int           first;
    int           second;
    int           word;
    int           lead;
    int           margins      [2];
    bit           reached      [int];
    time_t        target;
    time_t        due;
    $display("soft_backlog: two streams at Ug - 3 - X in one cycle, X from a stalled output");
    soft_profile = make_profile(64, 48, 4, 40000, 200, 0, 1'b1);
    long_hard    = make_profile(458, 410, 10, 1000, 284, 0, 1'b0);
    far_hard     = make_profile(64, 48, 4, 60000, 200, 0, 1'b0);
    sel_time     = 60;
    reenc_time   = 100;

    // Measure the cycles from a word's end to its decision
    ingest_word(0, soft_profile, 1'b0, REASON_NONE, 0, PLAN_CORRECT, 1, word);
    while (!words[word].done) @(posedge clk);
    lead      = time_gap(words[word].end_stamp, words[word].decide_time);
    corr_hold = '1;

    ingest_word(1, soft_profile, 1'b0, REASON_NONE, 0, PLAN_CORRECT, 1, first);
    ingest_word(2, soft_profile, 1'b0, REASON_NONE, 0, PLAN_CORRECT, 1, second);
    wait_stage(first, STAGE_CORR);
    wait_stage(second, STAGE_INTERP);
    repeat (decision_time(soft_profile, 0) + 20) @(posedge clk);
    $display("soft_backlog: jobs of streams 1 and 2 on engines %0d and %0d, %s and %s",
             words[first].engine, words[second].engine, words[first].stage.name(),
             words[second].stage.name());

    // Stall the output and fill streams 3 and 5
    output_stalled = 1'b1;
    while (output_busy > 0) @(posedge clk);
    for (int i = 0; i < 3; i++) begin
      ingest_word(3, long_hard, 1'b1, REASON_NONE, 0, PLAN_CORRECT, -1, word);
    end
    for (int i = 0; i < 2; i++) begin
      ingest_word(5, far_hard, 1'b1, REASON_NONE, 0, PLAN_CORRECT, -1, word);
    end

    // Add the hard words that set Ug of streams 1 and 2
    target = time_now + 1200;
    due = lone_due(soft_profile, target, model_remaining(3) + words[first].beats);
    ingest_due(1, soft_profile, 1'b1, 0, PLAN_CORRECT, -1, due, word);
    due = lone_due(soft_profile, target,
                   model_remaining(3) + model_remaining(1) + words[second].beats);
    ingest_due(2, soft_profile, 1'b1, 0, PLAN_CORRECT, -1, due, word);
    repeat (20) @(posedge clk);
    $display(
        "soft_backlog: X of streams 1 and 2 %0d and %0d, Ug - 3 - X at TIME %0d and %0d, planned %0d",
        model_backlog(1), model_backlog(2), model_reach(1), model_reach(2), target);
    if ((model_reach(1) != target) || (model_reach(2) != target)) begin
      fail("soft_backlog: the streams do not reach Ug - 3 - X at the planned TIME");
    end

    // Both jobs expire when TIME reaches Ug - 3 - X, not later
    while (!words[first].expiry_seen || !words[second].expiry_seen) begin
      if (time_gap(target, time_now) > EXPIRE_END_BOUND) begin
        break;
      end
      @(posedge clk);
    end
    check_expiry("soft_backlog", first, target);
    check_expiry("soft_backlog", second, target);
    corr_hold = '0;

    // Lone candidates behind the stalled streams. X depends on the candidate's own urgency, which
    // depends on X, so settle both in a few passes.
    margins   = '{-1, 0};
    foreach (margins[i]) begin
      int    stream;
      int    backlog;
      int    beats;
      time_t reach;
      stream  = 4 + 2 * i;
      beats   = (int'(soft_profile.k) + 3) / 4;
      reach   = time_now + time_t'(int'(geom_of(soft_profile).rows) + end_lead + lead);
      reach   = reach + time_t'(spec_prep(soft_profile) + spec_run(soft_profile, 0) + margins[i]);
      backlog = 0;
      for (int pass = 0; pass < 4; pass++) begin
        due     = lone_due(soft_profile, reach, backlog);
        backlog = backlog_before(stream, due - time_t'(beats));
      end
      due = lone_due(soft_profile, reach, backlog);
      ingest_due(stream, soft_profile, 1'b0, 0, PLAN_CORRECT, -1, due, word);
      while (!words[word].decided) @(posedge clk);
      reached[words[word].room] = 1'b1;
      $display("soft_backlog: candidate of stream %0d with X %0d: Ug - 3 - X - E %0d, admitted %0d",
               stream, model_backlog(stream), words[word].room, words[word].admitted);
      if (words[word].admitted != (words[word].room >= 0)) begin
        fail($sformatf(
             "soft_backlog: word %0d admitted %0d with Ug - 3 - X - E = %0d",
             word,
             words[word].admitted,
             words[word].room
             ));
      end
    end
    if (!reached.exists(-1) || !reached.exists(0)) begin
      fail("soft_backlog: no candidate met the admission test at Ug - 3 - X - E = -1 and 0");
    end
    output_stalled = 1'b0;
  endtask

  // -------------------------------------------------------------------------
  // Total backlog test
  //
  // Y, the beats of every joined word whose release has not started, is kept from the ports.
  // A word joins five cycles after its word end, and its beats leave Y in the cycle after its
  // release starts. Y is read two cycles after that, backlog_fits follows a cycle later, and the
  // drain that expires and refuses soft jobs a cycle after backlog_fits.

  localparam int JOIN_AFTER_END = 5;
  localparam int TOTAL_LAG = 2;
  localparam int DRAIN_AFTER_END = JOIN_AFTER_END + TOTAL_LAG + 2;
  localparam int DRAIN_AFTER_WAIT = 1;
  localparam int DRAIN_AFTER_DL_MIN = 2;
  localparam int DRAIN_AFTER_TAKE = 3;
  localparam int FITS_HISTORY = JOIN_AFTER_END + TOTAL_LAG + 2;

  longint      joined_beats;
  longint      left_beats;
  longint      joined_history[$];
  longint      left_history  [$];
  int          limit_history [$];
  int unsigned fits_checks;
  int unsigned over_cycles;

  // Y as the testbench sees it now
  function automatic int model_total();
    int beats;
    beats = 0;
    for (int s = 0; s < STREAMS; s++) begin
      beats += model_remaining(s);
    end
    return beats;
  endfunction

  // Check backlog_fits against the joins and releases of the cycles that it reads
  task automatic observe_fits();
    int last;
    int total;
    bit expected;
    if (word_end && (job_word(word_end_job) >= 0)) begin
      joined_beats += words[job_word(word_end_job)].beats;
    end
    if (rel_valid && rel_ready) begin
      left_beats += (int'(rel.geom.k) + 3) / 4;
    end
    joined_history.push_back(joined_beats);
    left_history.push_back(left_beats);
    limit_history.push_back(int'(backlog_limit));
    if (joined_history.size() > FITS_HISTORY) begin
      joined_history.delete(0);
      left_history.delete(0);
      limit_history.delete(0);
    end
    if (joined_history.size() < FITS_HISTORY) begin
      return;
    end
    last = FITS_HISTORY - 1;
    total = int'(joined_history[last-(JOIN_AFTER_END+TOTAL_LAG+1)]
                 - left_history[last-(TOTAL_LAG+2)]);
    expected = (total <= limit_history[last-1]);
    fits_checks++;
    over_cycles += int'(!expected);
    if (backlog_fits !== expected) begin
      fail($sformatf(
           "backlog_fits %b with Y %0d and limit %0d", backlog_fits, total, limit_history[last-1]));
    end
  endtask

  task automatic clear_fits();
    joined_beats = 0;
    left_beats   = 0;
    joined_history.delete();
    left_history.delete();
    limit_history.delete();
  endtask

  // TIME of the coming cycle, in which a value set now with a nonblocking assignment holds
  function automatic time_t next_time();
    return time_now + 1'b1;
  endfunction

  // Hold two long soft jobs in the correctors, on streams 1 and 2
  task automatic hold_two(brc_profile_t profile, output int first, output int second);
    decision_checks = 1'b0;
    sel_time        = 60;
    reenc_time      = 100;
    corr_hold       = '1;
    ingest_word(1, profile, 1'b0, REASON_NONE, 0, PLAN_CORRECT, 1, first);
    ingest_word(2, profile, 1'b0, REASON_NONE, 0, PLAN_CORRECT, 1, second);
    wait_stage(first, STAGE_CORR);
    wait_stage(second, STAGE_CORR);
    $display("%s: jobs of streams 1 and 2 held in the correctors, Y %0d", test_name, model_total());
  endtask

  // Add hard words behind the held jobs until Y reaches the given value
  task automatic fill_to(brc_profile_t profile, int target);
    int word;
    int stream;
    stream = 1;
    while (model_total() + (int'(profile.k) + 3) / 4 <= target) begin
      ingest_word(stream, profile, 1'b1, REASON_NONE, 0, PLAN_CORRECT, -1, word);
      stream = 3 - stream;
    end
  endtask

  // No held job expires for a while
  task automatic expect_kept(int first, int second, int cycles, string why);
    repeat (cycles) @(posedge clk);
    if (words[first].expiry_seen || words[second].expiry_seen) begin
      fail($sformatf("%s: a held job expired %s", test_name, why));
    end else begin
      $display("%s: held jobs kept for %0d cycles %s, Y %0d", test_name, cycles, why,
               model_total());
    end
  endtask

  // Both held jobs expire at the given TIME
  task automatic expect_drained(int first, int second, time_t target, string why);
    while ((!words[first].expiry_seen || !words[second].expiry_seen) && (time_gap(
        target, time_now
    ) <= EXPIRE_END_BOUND)) begin
      @(posedge clk);
    end
    for (int i = 0; i < 2; i++) begin
      int word;
      word = (i == 0) ? first : second;
      if (!words[word].expiry_seen) begin
        fail($sformatf("%s: word %0d did not expire %s", test_name, word, why));
      end else begin
        $display("%s: word %0d expired at TIME %0d %s, expected %0d", test_name, word,
                 words[word].expiry_time, why, target);
        if (words[word].expiry_time != target) begin
          fail($sformatf("%s: word %0d expired at the wrong TIME", test_name, word));
        end
      end
    end
  endtask

  // Send a lone candidate and check its admission
  task automatic expect_candidate(brc_profile_t profile, int stream, bit admit, output int word);
    ingest_word(stream, profile, 1'b0, REASON_NONE, 0, PLAN_CORRECT, int'(admit), word);
    while (!words[word].decided) @(posedge clk);
    $display("%s: candidate of stream %0d with Y %0d and limit %0d admitted %0d", test_name,
             stream, model_total(), backlog_limit, words[word].admitted);
  endtask

  // Let the held jobs and every word go
  task automatic release_all();
    corr_hold      = '0;
    output_stalled = 1'b0;
  endtask

  // A long word in the block: the held jobs are kept while Y is at the limit and both expire
  // when one more word takes Y over it. While the test is on and Y is over, a candidate is
  // refused, and once Y is back within the limit one is admitted and corrected.
  task automatic test_drain_long();
    brc_profile_t profile;
    int           first;
    int           second;
    int           word;
    time_t        target;
    profile = make_profile(64, 48, 4, 40000, 200, 0, 1'b1);
    hold_two(profile, first, second);
    dl_min        <= DEADLINE_W'(30000);
    backlog_limit <= backlog_t'(model_total() + 5 * words[first].beats);
    @(posedge clk);
    fill_to(profile, int'(backlog_limit));
    if (model_total() != int'(backlog_limit)) begin
      fail("drain_long: Y did not reach the limit");
    end
    expect_kept(first, second, 40, "with Y at the limit");

    output_stalled = 1'b1;
    ingest_word(3, profile, 1'b1, REASON_NONE, 0, PLAN_CORRECT, -1, word);
    target = words[word].end_stamp + time_t'(DRAIN_AFTER_END);
    expect_drained(first, second, target, "when Y went over the limit");

    expect_candidate(profile, 4, 1'b0, word);
    release_all();
    while (model_total() != 0) @(posedge clk);
    repeat (20) @(posedge clk);
    expect_candidate(profile, 5, 1'b1, word);
    expect_corrected("drain_long", word);
  endtask

  // One DEADLINE for every word: nothing is long, so neither expiry nor refusal follows Y
  task automatic test_drain_off();
    brc_profile_t profile;
    int           first;
    int           second;
    int           word;
    profile = make_profile(64, 48, 4, 40000, 200, 0, 1'b1);
    dl_min        <= DEADLINE_W'(40000);
    backlog_limit <= backlog_t'(10);
    hold_two(profile, first, second);
    fill_to(profile, 30 * words[first].beats);
    expect_kept(first, second, 300, "with one DEADLINE and Y far over the limit");
    expect_candidate(profile, 3, 1'b1, word);
    release_all();
    expect_corrected("drain_off", first);
    expect_corrected("drain_off", second);
    expect_corrected("drain_off", word);
  endtask

  // An APPLY that waits turns the test on without a long word
  task automatic test_drain_wait();
    brc_profile_t profile;
    int           first;
    int           second;
    int           word;
    time_t        target;
    profile = make_profile(64, 48, 4, 40000, 200, 0, 1'b1);
    dl_min        <= DEADLINE_W'(40000);
    backlog_limit <= backlog_t'(10);
    hold_two(profile, first, second);
    fill_to(profile, 6 * words[first].beats);
    expect_kept(first, second, 40, "before the APPLY waits");

    output_stalled = 1'b1;
    backlog_wait <= 1'b1;
    target = next_time() + time_t'(DRAIN_AFTER_WAIT);
    expect_drained(first, second, target, "when the APPLY began to wait");
    expect_candidate(profile, 3, 1'b0, word);

    // Within the limit the waiting APPLY neither refuses nor expires
    backlog_limit <= '1;
    repeat (10) @(posedge clk);
    expect_candidate(profile, 4, 1'b1, word);
    release_all();
    expect_corrected("drain_wait", word);
    backlog_wait <= 1'b0;
  endtask

  // A lower dl_min marks the words already in the block
  task automatic test_drain_lower();
    brc_profile_t profile;
    int           first;
    int           second;
    time_t        target;
    profile = make_profile(64, 48, 4, 40000, 200, 0, 1'b1);
    dl_min        <= DEADLINE_W'(40000);
    backlog_limit <= backlog_t'(10);
    hold_two(profile, first, second);
    fill_to(profile, 6 * words[first].beats);
    expect_kept(first, second, 40, "while dl_min equals every window");

    dl_min <= DEADLINE_W'(39999);
    target = next_time() + time_t'(DRAIN_AFTER_DL_MIN);
    expect_drained(first, second, target, "when dl_min fell below the windows");
    release_all();
  endtask

  // A long word counts from the cycle after its slot is taken, before it joins
  task automatic test_drain_take();
    brc_profile_t profile;
    brc_profile_t long_profile;
    int           first;
    int           second;
    int           word;
    time_t        target;
    profile      = make_profile(64, 48, 4, 40000, 200, 0, 1'b1);
    long_profile = make_profile(64, 48, 4, 40001, 200, 0, 1'b0);
    dl_min        <= DEADLINE_W'(40000);
    backlog_limit <= backlog_t'(10);
    hold_two(profile, first, second);
    fill_to(profile, 6 * words[first].beats);
    expect_kept(first, second, 40, "before a long word comes");

    ingest_word(5, long_profile, 1'b1, REASON_NONE, 0, PLAN_CORRECT, -1, word);
    target = words[word].end_stamp - time_t'(geom_of(long_profile).rows) +
        time_t'(DRAIN_AFTER_TAKE);
    expect_drained(first, second, target, "once the long word's slot was taken");
    release_all();
  endtask

  task automatic check_expiry(string test, int word, time_t reach);
    if (!words[word].expiry_seen) begin
      fail($sformatf("%s: word %0d did not expire", test, word));
      return;
    end
    $display("%s: word %0d of stream %0d expired at TIME %0d, Ug - 3 - X at %0d", test, word,
             words[word].stream, words[word].expiry_time, reach);
    if (words[word].expiry_time != reach) begin
      fail($sformatf("%s: word %0d did not expire when TIME reached Ug - 3 - X", test, word));
    end
  endtask

  // -------------------------------------------------------------------------
  // Waiting job of another code ahead of the new job

  // A (458, 410) job with eta 4 waits on the last engine, and a (512, 504) job with eta 6, whose
  // decision bound is a third of the waiting job's, is bound behind it. With two engines a long
  // job keeps engine 0 busy. The units take the specification's bounds, so the new job enters
  // brc_corr only once the waiting job has committed, later than B + W + S_j allows for.
  task automatic test_chain_mixed();
    brc_profile_t long_code;
    brc_profile_t waiting_code;
    brc_profile_t new_code;
    int           engine;
    int           long_job;
    int           waiting;
    int           word;
    time_t        start;
    time_t        queue_bound;
    time_t        chain_bound;
    $display("soft_chain_mixed: a (512, 504) job behind a waiting (458, 410) job with a larger D");
    long_code    = make_profile(458, 410, 10, 40000, 300, 0, 1'b1);
    waiting_code = make_profile(458, 410, 4, 40000, 300, 0, 1'b1);
    new_code     = make_profile(512, 504, 6, 40000, 300, 0, 1'b1);
    worst_case   = 1'b1;
    sel_time     = 150;
    reenc_time   = 1000;
    engine       = SOFT_ENGINES - 1;
    $display("soft_chain_mixed: waiting job D %0d, C %0d, Q %0d; new job D %0d, C %0d, S %0d",
             spec_decision(waiting_code, 0), spec_corr(waiting_code, 0), spec_charge(waiting_code, 0
             ), spec_decision(new_code, 0), spec_corr(new_code, 0), spec_run(new_code, 0));

    // Keep engine 0 interpolating a long job
    if (SOFT_ENGINES > 1) begin
      ingest_word(0, long_code, 1'b0, REASON_NONE, 0, PLAN_CORRECT, 1, long_job);
      expect_engine("soft_chain_mixed", long_job, 0);
      wait_stage(long_job, STAGE_INTERP);
    end

    // Send the waiting job and the new job back to back, so that the first is still queued
    ingest_word(1, waiting_code, 1'b0, REASON_NONE, 0, PLAN_CORRECT, 1, waiting);
    ingest_word(2, new_code, 1'b0, REASON_NONE, 0, PLAN_CORRECT, 1, word);
    expect_engine("soft_chain_mixed", waiting, engine);
    expect_engine("soft_chain_mixed", word, engine);

    // Compute both bounds from the waiting job's preparation end B
    start = words[waiting].decide_time + time_t'(spec_prep(waiting_code));
    queue_bound = start + time_t'(spec_charge(waiting_code, 0) + spec_run(new_code, 0));
    chain_bound = start + time_t
        '(spec_charge(waiting_code, 0) + spec_decision(waiting_code, 0) + spec_corr(new_code, 0));
    $display("soft_chain_mixed: B at TIME %0d, B + W + S_j %0d, B + W + Dmax + C_j %0d", start,
             queue_bound, chain_bound);
    $display("soft_chain_mixed: admission estimate %0d", words[word].decide_estimate);
    if (time_gap(queue_bound, chain_bound) <= ESTIMATE_SLACK) begin
      fail("soft_chain_mixed: the waiting job's chain does not decide the estimate");
    end
    if (words[word].decide_estimate != chain_bound) begin
      fail($sformatf(
           "soft_chain_mixed: admission estimate %0d, expected B + W + Dmax + C_j = %0d",
           words[word].decide_estimate,
           chain_bound
           ));
    end

    // The new job must finish past the old bound and within the new one
    expect_corrected("soft_chain_mixed", waiting);
    expect_corrected("soft_chain_mixed", word);
    $display(
        "soft_chain_mixed: new job finished %0d cycles after B + W + S_j, %0d before the estimate",
        time_gap(queue_bound, words[word].finish_time), time_gap(words[word].finish_time,
                                                                 chain_bound));
    if (time_gap(queue_bound, words[word].finish_time) <= 0) begin
      fail("soft_chain_mixed: the new job finished within B + W + S_j");
    end
    if (time_gap(words[word].finish_time, chain_bound) < 0) begin
      fail("soft_chain_mixed: the new job finished after B + W + Dmax + C_j");
    end
    if (SOFT_ENGINES > 1) begin
      expect_corrected("soft_chain_mixed", long_job);
    end
  endtask

  // -------------------------------------------------------------------------
  // Finish bound with jobs of other codes ahead on one engine

  // Cycles from the call of ingest_word to the word's decision, less its rows
  function automatic int decide_lead(int word);
    return time_gap(words[word].call_time, words[word].decide_time) -
        int'(geom_of(words[word].profile).rows);
  endfunction

  // Send a failing word so that its admission is decided at the given TIME
  task automatic ingest_decided_at(int stream, brc_profile_t profile, int lead, time_t decide,
                                   output int word);
    wait_time(decide - time_t'(int'(geom_of(profile).rows) + lead));
    ingest_word(stream, profile, 1'b0, REASON_NONE, 0, PLAN_CORRECT, 1, word);
  endtask

  // Print a job's finish beside its estimate
  task automatic report_finish(string test, int word);
    expect_corrected(test, word);
    $display("%s: word %0d started at TIME %0d, estimate +%0d, finished +%0d", test, word,
             words[word].start_time, words[word].estimate[words[word].engine], time_gap(
             words[word].decide_time, words[word].finish_time));
  endtask

  // A (458, 410) job y holds brc_corr while x, of the same code with 40 erasures, decides, so x
  // waits in INTERP beside a short job a, and the short job b starts only once x enters brc_corr.
  // The oldest waiting job w is READY when a (32, 16) job with eta 10 is decided after b's
  // interpolation, so the estimate charges w's start from TIME, while w starts only once a has
  // entered brc_corr behind x's commit, about 1,090 cycles after b.
  task automatic test_finish_hold();
    brc_profile_t long_code;
    brc_profile_t short_code;
    brc_profile_t new_code;
    int           y;
    int           x;
    int           a;
    int           b;
    int           w;
    int           word;
    int           lead;
    time_t        grant;
    long_code  = make_profile(458, 410, 4, 40000, 300, 0, 1'b1);
    short_code = make_profile(16, 8, 4, 40000, 176, 0, 1'b1);
    new_code   = make_profile(32, 16, 10, 40000, 180, 0, 1'b1);
    worst_case = 1'b1;
    sel_time   = 150;
    reenc_time = 100;
    $display("soft_finish_hold: x D %0d C %0d, short J %0d D %0d C %0d Q %0d", spec_decision(
             long_code, 40), spec_corr(long_code, 40), spec_interval(short_code, 0), spec_decision(
             short_code, 0), spec_corr(short_code, 0), spec_charge(short_code, 0));
    $display("soft_finish_hold: new job D %0d C %0d S %0d, preparation %0d", spec_decision(
             new_code, 0), spec_corr(new_code, 0), spec_run(new_code, 0), spec_prep(new_code));

    ingest_word(0, long_code, 1'b0, REASON_NONE, 0, PLAN_CORRECT, 1, y);
    ingest_word(1, long_code, 1'b0, REASON_NONE, 40, PLAN_CORRECT, 1, x);
    ingest_word(2, short_code, 1'b0, REASON_NONE, 0, PLAN_CORRECT, 1, a);
    ingest_word(3, short_code, 1'b0, REASON_NONE, 0, PLAN_CORRECT, 1, b);
    ingest_word(4, short_code, 1'b0, REASON_NONE, 0, PLAN_CORRECT, 1, w);
    wait_stage(w, STAGE_QUEUED);
    lead = decide_lead(y);

    // Decide the new job just after b's interpolation. The stand-ins start b 148 cycles after
    // the grant of y's commit is seen.
    while (!words[y].commit_seen) @(posedge clk);
    grant = time_now;
    ingest_decided_at(5, new_code, lead, grant + time_t'(148 + interp_span(short_code, 0) + 8),
                      word);
    wait_stage(word, STAGE_QUEUED);
    $display("soft_finish_hold: b started at TIME %0d, new job decided at %0d with w %s",
             words[b].start_time, words[word].decide_time, words[w].stage.name());

    report_finish("soft_finish_hold", y);
    report_finish("soft_finish_hold", x);
    report_finish("soft_finish_hold", a);
    report_finish("soft_finish_hold", b);
    report_finish("soft_finish_hold", w);
    report_finish("soft_finish_hold", word);
  endtask

  // A (458, 410) job r interpolates, and a short job waits READY behind it. A (458, 410) job,
  // whose preparation is longer than the short job's charge, and a (32, 16) job with eta 10 are
  // decided after r's interpolation and before the short job starts. The second waiting job ends
  // its preparation later than B plus the short job's charge, and the new job finishes later
  // than its estimate. Selection takes T_sel of (458, 410) for the long job.
  task automatic test_finish_prep();
    brc_profile_t long_code;
    brc_profile_t short_code;
    brc_profile_t new_code;
    int           r;
    int           w;
    int           second;
    int           word;
    int           lead;
    long_code  = make_profile(458, 410, 4, 40000, 300, 0, 1'b1);
    short_code = make_profile(16, 8, 4, 40000, 176, 0, 1'b1);
    new_code   = make_profile(32, 16, 10, 40000, 180, 0, 1'b1);
    worst_case = 1'b1;
    sel_time   = 150;
    reenc_time = 1000;
    $display("soft_finish_prep: short Q %0d, long preparation %0d Q %0d, new job S %0d",
             spec_charge(short_code, 0), spec_prep(long_code), spec_charge(long_code, 0), spec_run(
             new_code, 0));

    ingest_word(0, long_code, 1'b0, REASON_NONE, 0, PLAN_CORRECT, 1, r);
    ingest_word(1, short_code, 1'b0, REASON_NONE, 0, PLAN_CORRECT, 1, w);
    wait_stage(r, STAGE_INTERP);
    lead = decide_lead(r);

    // Give the long job the selector's bound of its code, and the new job the default again
    sel_time = 245;
    second = -1;
    fork
      begin
        while ((second < 0) || !words[second].decided) @(posedge clk);
        sel_time = 150;
      end
    join_none
    ingest_decided_at(2, long_code, lead, words[r].start_time + time_t'(spec_interval(long_code, 0
                      ) - 21), second);
    ingest_word(3, new_code, 1'b0, REASON_NONE, 0, PLAN_CORRECT, 1, word);
    wait_stage(word, STAGE_QUEUED);
    $display("soft_finish_prep: r started at TIME %0d, decisions at %0d and %0d with w %s",
             words[r].start_time, words[second].decide_time, words[word].decide_time,
             words[w].stage.name());

    report_finish("soft_finish_prep", r);
    report_finish("soft_finish_prep", w);
    report_finish("soft_finish_prep", second);
    report_finish("soft_finish_prep", word);
  endtask

  // Every job of (16, 8). Job b holds the re-encoder in READY while a interpolates, so the
  // re-encoding of w starts only with b's start. A job decided after b's short interpolation sees
  // w in REENC with its own preparation bound long past, while w ends its re-encoding 1,000
  // cycles after b's start.
  task automatic test_finish_reenc();
    brc_profile_t short_code;
    int           a;
    int           b;
    int           w;
    int           word;
    int           lead;
    short_code = make_profile(16, 8, 4, 40000, 176, 0, 1'b1);
    worst_case = 1'b1;
    sel_time   = 150;
    reenc_time = 1000;
    $display("soft_finish_reenc: J %0d D %0d C %0d Q %0d S %0d", spec_interval(short_code, 0),
             spec_decision(short_code, 0), spec_corr(short_code, 0), spec_charge(short_code, 0),
             spec_run(short_code, 0));

    ingest_word(0, short_code, 1'b0, REASON_NONE, 0, PLAN_CORRECT, 1, a);
    ingest_word(1, short_code, 1'b0, REASON_NONE, 0, PLAN_CORRECT, 1, b);
    ingest_word(2, short_code, 1'b0, REASON_NONE, 0, PLAN_CORRECT, 1, w);
    wait_stage(b, STAGE_INTERP);
    lead = decide_lead(a);
    ingest_decided_at(3, short_code, lead, words[b].start_time + time_t'(150), word);
    wait_stage(word, STAGE_QUEUED);
    $display("soft_finish_reenc: b started at TIME %0d, new job decided at %0d with w %s",
             words[b].start_time, words[word].decide_time, words[w].stage.name());

    report_finish("soft_finish_reenc", a);
    report_finish("soft_finish_reenc", b);
    report_finish("soft_finish_reenc", w);
    report_finish("soft_finish_reenc", word);
  endtask

  // -------------------------------------------------------------------------
  // Admission at the boundary behind stored charges

  // Check a probe's Ug - 3 - X against the planned finish E, and its admission against that margin
  task automatic check_probe(string test, int word, int seen, int margin);
    if (seen != margin) begin
      fail($sformatf(
           "%s: word %0d met Ug - 3 - X at %0d from the planned finish, not %0d",
           test,
           word,
           seen,
           margin
           ));
    end
    if (words[word].admitted != (seen >= 0)) begin
      fail($sformatf(
           "%s: word %0d admitted %0d with Ug - 3 - X - E = %0d",
           test,
           word,
           words[word].admitted,
           seen
           ));
    end
  endtask

  // Decide two words of one profile against the same planned finish, Ug - 3 - X one cycle short
  // of it and then exactly at it. Only the second must be admitted.
  task automatic probe_boundary(string test, brc_profile_t profile, int stream, time_t finish,
                                time_t decide, int spacing, output int admitted_word);
    int margins[2];
    margins = '{-1, 0};
    foreach (margins[i]) begin
      int    word;
      int    best;
      int    seen;
      time_t reach;
      reach = finish + time_t'(margins[i]);
      ingest_decided(stream + i, profile, 0, -1, decide + time_t'(i * spacing), word, 1'b1,
                     lone_due(profile, reach));
      while (!words[word].decided) @(posedge clk);

      // Recover Ug - 3 - X at the decision from the room that the model recorded
      best = words[word].estimate[0];
      for (int e = 1; e < SOFT_ENGINES; e++) begin
        if (words[word].estimate[e] < best) best = words[word].estimate[e];
      end
      seen = time_gap(finish, words[word].decide_time + time_t'(words[word].room + best));
      $display("%s: word %0d decided at TIME %0d, Ug - 3 - X - E %0d, admitted %0d", test, word,
               words[word].decide_time, seen, words[word].admitted);
      $display("%s: planned finish %0d, model estimate %0d", test, finish,
               words[word].decide_time + time_t'(best));
      check_probe(test, word, seen, margins[i]);
      admitted_word = word;
    end
  endtask

  // A (458, 410) job is admitted on an idle engine, so its charge is Q alone, and stays in
  // selection and re-encoding while two probes of a short code with SOFT_BUDGET 7,000 are decided
  // behind it. Their finish is B + W + S with B the waiting job's preparation end and W its Q.
  task automatic test_stored_charge();
    brc_profile_t long_code;
    brc_profile_t probe;
    int           first;
    int           word;
    time_t        start;
    time_t        finish;
    time_t        decide;
    long_code  = make_profile(458, 410, 10, 40000, 300, 0, 1'b1);
    probe      = make_profile(16, 8, 4, 40000, 176, 7000, 1'b1);
    worst_case = 1'b1;
    sel_time   = 245;
    reenc_time = 1000;
    $display("soft_stored_charge: waiting job Q %0d D %0d, preparation %0d; probe S %0d C %0d",
             spec_charge(long_code, 0), spec_decision(long_code, 0), spec_prep(long_code),
             spec_run(probe, 0), spec_corr(probe, 0));

    ingest_word(0, long_code, 1'b0, REASON_NONE, 0, PLAN_CORRECT, 1, first);
    while (!words[first].decided) @(posedge clk);

    // Plan E_queue and check that it decides the estimate
    start  = words[first].decide_time + time_t'(spec_prep(long_code));
    finish = start + time_t'(spec_charge(long_code, 0) + spec_run(probe, 0));
    decide = words[first].decide_time + time_t'(100);
    $display("soft_stored_charge: B at TIME %0d, B + W + S %0d", start, finish);
    if ((time_gap(
            start + time_t'(spec_charge(
                long_code, 0
            ) + spec_decision(
                long_code, 0
            ) + spec_corr(
                probe, 0
            )),
            finish
        ) <= 0) || (time_gap(
            decide + time_t'(300 + spec_prep(probe) + spec_run(probe, 0)), finish
        ) <= 0)) begin
      fail("soft_stored_charge: the queue bound does not decide the estimate");
    end

    probe_boundary("soft_stored_charge", probe, 1, finish, decide, 300, word);
    $display("soft_stored_charge: the waiting job was %s at the last decision",
             words[first].stage.name());
    if (!(words[first].stage inside {STAGE_QUEUED, STAGE_REENC})) begin
      fail("soft_stored_charge: the waiting job left re-encoding before the probes");
    end
    expect_corrected("soft_stored_charge", first);
    wait_stage(word, STAGE_ENDED);
    $display("soft_stored_charge: admitted probe ended %s", words[word].side.reason.name());
  endtask

  // Three jobs of different codes wait on one engine, with the smallest charge neither in the
  // first nor in the last table entry. A (512, 464) job decided behind them has a preparation
  // longer than that charge, so its own charge carries the difference. Two probes decided once
  // the first job interpolates see B as its start plus its charge and W as the other three.
  task automatic test_least_charge();
    brc_profile_t long_code;
    brc_profile_t short_code;
    brc_profile_t wide_code;
    brc_profile_t parity_code;
    brc_profile_t probe;
    int           jobs        [4];
    int           charges     [4];
    int           corr_most;
    int           least;
    int           decide_most;
    int           word;
    time_t        start;
    time_t        finish;
    long_code = make_profile(458, 410, 10, 40000, 300, 0, 1'b1);
    short_code = make_profile(16, 8, 4, 40000, 176, 0, 1'b1);
    wide_code = make_profile(32, 16, 10, 40000, 180, 0, 1'b1);
    parity_code = make_profile(512, 464, 10, 40000, 300, 0, 1'b1);
    probe = make_profile(16, 8, 4, 40000, 176, 4000, 1'b1);
    worst_case = 1'b1;
    sel_time = 245;
    reenc_time = 1000;

    // Charges Q* in admission order
    charges[0] = spec_charge(long_code, 0);
    corr_most = spec_corr(long_code, 0);
    charges[1] = larger(spec_charge(short_code, 0), corr_most) +
        larger(0, spec_prep(short_code) - charges[0]);
    least = (charges[1] < charges[0]) ? charges[1] : charges[0];
    corr_most = larger(corr_most, spec_corr(short_code, 0));
    charges[2] = larger(spec_charge(wide_code, 0), corr_most) +
        larger(0, spec_prep(wide_code) - least);
    least = (charges[2] < least) ? charges[2] : least;
    corr_most = larger(corr_most, spec_corr(wide_code, 0));
    charges[3] = larger(spec_charge(parity_code, 46), corr_most) +
        larger(0, spec_prep(parity_code) - least);
    $display(
        "soft_least_charge: Q* %0d, %0d, %0d and %0d, Qmin before the last %0d, its preparation %0d",
        charges[0], charges[1], charges[2], charges[3], least, spec_prep(parity_code));
    if ((charges[1] >= charges[0]) || (charges[1] >= charges[2]) || (spec_prep(
            parity_code
        ) <= least)) begin
      fail("soft_least_charge: the charges do not put the smallest in the middle entry");
    end

    ingest_word(0, long_code, 1'b0, REASON_NONE, 0, PLAN_CORRECT, 1, jobs[0]);
    ingest_word(1, short_code, 1'b0, REASON_NONE, 0, PLAN_CORRECT, 1, jobs[1]);
    ingest_word(2, wide_code, 1'b0, REASON_NONE, 0, PLAN_CORRECT, 1, jobs[2]);
    ingest_word(3, parity_code, 1'b0, REASON_NONE, 46, PLAN_CORRECT, 1, jobs[3]);
    while (!words[jobs[3]].decided) @(posedge clk);
    if (words[jobs[0]].started) begin
      fail("soft_least_charge: the first job started before the (512, 464) job was decided");
    end
    wait_stage(jobs[0], STAGE_INTERP);

    // Plan E_queue from the first job's start and check that it decides the estimate
    start = words[jobs[0]].start_time + time_t'(charges[0]);
    finish = start + time_t'(charges[1] + charges[2] + charges[3] + spec_run(probe, 0));
    decide_most = larger(
        larger(
            spec_decision(short_code, 0), spec_decision(wide_code, 0)
        ),
        spec_decision(
            parity_code, 46)
    );
    $display("soft_least_charge: first job started at TIME %0d, B %0d, B + W + S %0d",
             words[jobs[0]].start_time, start, finish);
    if ((time_gap(
            start + time_t'(charges[1] + charges[2] + charges[3] + decide_most + spec_corr(
                probe, 0
            )),
            finish
        ) <= 0) || (time_gap(
            words[jobs[0]].start_time + time_t'(spec_own(
                long_code, 0
            ) + charges[1] + charges[2] + charges[3] + spec_corr(
                probe, 0
            )),
            finish
        ) <= 0)) begin
      fail("soft_least_charge: the queue bound does not decide the estimate");
    end

    probe_boundary("soft_least_charge", probe, 4, finish, words[jobs[0]].start_time + time_t'(200),
                   300, word);
    $display("soft_least_charge: at the last decision the jobs were %s, %s, %s and %s",
             words[jobs[0]].stage.name(), words[jobs[1]].stage.name(), words[jobs[2]].stage.name(),
             words[jobs[3]].stage.name());
    if ((words[jobs[0]].stage != STAGE_INTERP) || !words[jobs[0]].in_interp) begin
      fail("soft_least_charge: the first job left its interpolation before the probes");
    end
    for (int i = 1; i < 4; i++) begin
      if (!(words[jobs[i]].stage inside {STAGE_QUEUED, STAGE_REENC, STAGE_READY})) begin
        fail($sformatf("soft_least_charge: job %0d started before the probes", i));
      end
    end
    foreach (jobs[i]) report_finish("soft_least_charge", jobs[i]);
  endtask

  // At (512, 504) with eta 6 the stand-in decides a lone job 160 cycles before its bound D, and C
  // exceeds D. Job a enters brc_corr at tau while w waits READY behind it, because the
  // interpolators take the next job only 120 cycles after they leave one, still within J. With no
  // other job in INTERP, K drops from tau_a + D + C to tau + C. Two (16, 8) probes decided just
  // after tau meet E_corr = K + W + C, the latest of the four bounds, one cycle short of
  // Ug - 3 - X and exactly at it, while the K of tau_a + D + C would refuse both.
  task automatic test_corr_lower();
    brc_profile_t roomy;
    brc_profile_t probe;
    int           ahead;
    int           waiter;
    int           word;
    int           entry;
    int           after;
    int           spacing;
    int           charge;
    int           others;
    int           margins     [2];
    int           probes      [2];
    time_t        tau;
    time_t        last_decide;
    time_t        lowered;
    time_t        unlowered;
    time_t        finish;
    roomy      = make_profile(512, 504, 6, 40000, 128 + 169, 0, 1'b1);
    probe      = make_profile(16, 8, 4, 40000, 176, 0, 1'b1);
    sel_time   = 60;
    reenc_time = 100;
    handover   = 120;
    after      = 8;
    spacing    = 24;
    $display("soft_corr_lower: D %0d, C %0d, Q %0d; probe D %0d, C %0d, S %0d, preparation %0d",
             spec_decision(roomy, 0), spec_corr(roomy, 0), spec_charge(roomy, 0), spec_decision(
             probe, 0), spec_corr(probe, 0), spec_run(probe, 0), spec_prep(probe));
    $display("soft_corr_lower: stand-in decision %0d, next start after %0d, J %0d", decision_time(
             roomy, 0), interp_span(roomy, 0) + handover, spec_interval(roomy, 0));
    if (interp_span(roomy, 0) + handover > spec_interval(roomy, 0)) begin
      fail("soft_corr_lower: the interpolators hold a job longer than J allows");
    end

    // Measure the cycles from a start in brc_interp to the corrector start
    ingest_word(0, roomy, 1'b0, REASON_NONE, 0, PLAN_CORRECT, 1, ahead);
    ingest_word(1, roomy, 1'b0, REASON_NONE, 0, PLAN_CORRECT, 1, waiter);
    wait_stage(ahead, STAGE_CORR);
    entry = time_gap(words[ahead].start_time, words[ahead].corr_time);
    $display("soft_corr_lower: corrector start %0d cycles after the start, job behind %s", entry,
             words[waiter].stage.name());
    expect_corrected("soft_corr_lower", ahead);
    expect_corrected("soft_corr_lower", waiter);

    // Start the job ahead and plan its corrector start
    ingest_word(2, roomy, 1'b0, REASON_NONE, 0, PLAN_CORRECT, 1, ahead);
    ingest_word(3, roomy, 1'b0, REASON_NONE, 0, PLAN_CORRECT, 1, waiter);
    wait_stage(ahead, STAGE_INTERP);
    wait_stage(waiter, STAGE_QUEUED);
    tau         = words[ahead].start_time + time_t'(entry);
    last_decide = tau + time_t'(after + spacing);
    charge      = words[waiter].charge;

    // Plan E_corr from both values of K and check that the lowered one decides the estimate
    lowered     = tau + time_t'(spec_corr(roomy, 0));
    unlowered   = words[ahead].start_time + time_t'(spec_own(roomy, 0));
    finish      = lowered + time_t'(charge + spec_corr(probe, 0));
    others      = larger(spec_prep(probe) + spec_run(probe, 0), charge + spec_run(probe, 0));
    others      = larger(others, charge + spec_own(probe, 0));
    others      = larger(others, charge + spec_decision(roomy, 0) + spec_corr(probe, 0));
    $display("soft_corr_lower: start at TIME %0d, tau %0d, W %0d", words[ahead].start_time, tau,
             charge);
    $display("soft_corr_lower: K %0d lowered, %0d unlowered, E_corr %0d and %0d", lowered,
             unlowered, finish, unlowered + time_t'(charge + spec_corr(probe, 0)));
    $display("soft_corr_lower: other bounds at most %0d at the last decision",
             last_decide + time_t'(others));
    if (time_gap(unlowered, lowered) >= 0) begin
      fail("soft_corr_lower: the corrector start does not lower K");
    end
    if (time_gap(last_decide + time_t'(others), finish) <= 0) begin
      fail("soft_corr_lower: the corrector bound does not decide the estimate");
    end

    // Send both probes before the first decision, because a (16, 8) word is decided 130 cycles
    // after its first beat and w starts 75 cycles after tau
    margins = '{-1, 0};
    foreach (margins[i]) begin
      ingest_decided(4 + i, probe, 0, -1, tau + time_t'(after + i * spacing), probes[i], 1'b1,
                     lone_due(probe, finish + time_t'(margins[i])));
    end

    // Check each decision against the planned finish, with Ug - 3 - X taken from the model
    foreach (probes[i]) begin
      int seen;
      int estimate;
      word = probes[i];
      while (!words[word].decided) @(posedge clk);
      estimate = words[word].estimate[0];
      seen = time_gap(finish, words[word].decide_time + time_t'(words[word].room + estimate));
      $display(
          "soft_corr_lower: word %0d decided at TIME %0d, Ug - 3 - X - E_corr %0d, admitted %0d",
          word, words[word].decide_time, seen, words[word].admitted);
      if (time_gap(words[word].decide_time + time_t'(estimate), finish) != 0) begin
        fail($sformatf(
             "soft_corr_lower: word %0d has the estimate %0d, not E_corr",
             word,
             words[word].decide_time + time_t'(estimate)
             ));
      end
      check_probe("soft_corr_lower", word, seen, margins[i]);
    end

    // Check that a entered brc_corr as planned and w still waited at the last decision
    $display("soft_corr_lower: corrector start at TIME %0d, job behind %s at the last decision",
             words[ahead].corr_time, words[waiter].stage.name());
    if (words[ahead].corr_time != tau) begin
      fail($sformatf(
           "soft_corr_lower: corrector start at TIME %0d, planned %0d", words[ahead].corr_time, tau
           ));
    end
    if (words[waiter].stage != STAGE_READY) begin
      fail("soft_corr_lower: the job behind left READY before the last probe");
    end
    if (time_gap(tau, words[probes[0]].decide_time) < 2) begin
      fail("soft_corr_lower: a probe was decided before K was lowered");
    end
    expect_corrected("soft_corr_lower", ahead);
    expect_corrected("soft_corr_lower", waiter);
    expect_corrected("soft_corr_lower", word);
  endtask

  // -------------------------------------------------------------------------
  // Main

  task automatic drain();
    int guard;
    guard = 0;
    forever begin
      bit all_done;
      all_done = 1'b1;
      foreach (words[i]) begin
        all_done &= words[i].done || words[i].lost;
      end
      if (all_done && (done_word_1 < 0) && (done_word_2 < 0)) begin
        break;
      end
      @(posedge clk);
      guard++;
      if (guard > 400000) begin
        fail("words still in flight after the drain limit");
        break;
      end
    end
    repeat (4) @(posedge clk);
  endtask

  initial begin
    int count;
    int delay;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("count=%d", count)) count = 0;
    if (!$value$plusargs("delay=%d", delay)) delay = 300;
    trace_on = $test$plusargs("trace");
    void'($urandom(seed));
    $display("tb_brc_sched_soft: test %s, seed %0d", test_name, seed);

    foreach (slot_word[i]) slot_word[i] = -1;
    edge_count      = 0;
    done_word_1     = -1;
    done_word_2     = -1;
    sel_time        = 245;
    reenc_time      = 1000;
    corr_time       = -1;
    handover        = 20;
    interp_extra    = 0;
    worst_case      = 1'b0;
    slow            = 1'b0;
    check_deadlines = 1'b0;
    late_messages   = 1'b0;
    decision_checks = 1'b1;
    fits_checks     = 0;
    over_cycles     = 0;
    clear_fits();
    finish_check_on   = 1'b1;
    finish_margin_min = 1 << 30;
    end_lead          = 1;
    reenc_hold        = '0;
    interp_keep       = '0;
    corr_hold         = '0;
    commit_hold       = '0;
    admit_total       = 0;
    for (int e = 0; e < SOFT_ENGINES; e++) begin
      last_reenc_number[e]  = -1;
      last_interp_number[e] = -1;
      last_dec_number[e]    = -1;
      last_corr_number[e]   = -1;
      idle_run[e]           = 0;
      held_run[e]           = 0;
    end
    expire_end_max      = 0;
    expire_burst_max    = 0;
    first_expired_word  = -1;
    expire_watch        = 1'b0;
    soft_latency_max    = 0;
    soft_latency_min    = 1 << 30;
    worst_slack         = 1 << 30;
    last_corrected_word = -1;
    last_verdict        = -VERDICT_GAP;
    interp_block_until  = 0;
    forced_stage        = 0;
    output_busy         = 0;
    output_stalled      = 1'b0;
    clear_models();

    rst_n              = 1'b0;
    dl_min             = '1;
    backlog_limit      = '1;
    backlog_wait       = 1'b0;
    take_req           = 1'b0;
    take_desc          = '0;
    word_end           = 1'b0;
    word_end_job       = '0;
    word_end_time      = '0;
    verdict_valid      = 1'b0;
    verdict            = '0;
    rel_ready          = 1'b0;
    out_done           = 1'b0;
    out_done_slot      = '0;
    rec_done_valid     = 1'b0;
    rec_done_job       = '0;
    reenc_start_ready  = '0;
    reenc_done_valid   = '0;
    reenc_done_job     = '0;
    interp_load_free   = '0;
    interp_start_ready = '0;
    interp_done_valid  = '0;
    interp_done_job    = '0;
    dec_valid          = '0;
    dec                = '0;
    corr_start_ready   = '0;
    corr_result_valid  = '0;
    corr_result        = '0;
    commit_done_valid  = '0;
    commit_done        = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    case (test_name)
      "basic": test_basic();
      "dr17": test_dr17((count != 0) ? count : 12);
      "dr19": test_dr19((count != 0) ? count : 5000);
      "expiry": test_expiry();
      "saturate": test_saturate((count != 0) ? count : 120, delay);
      "reserve": test_reserve((count != 0) ? count : 1500);
      "queue_full": test_queue_full();
      "random": test_random((count != 0) ? count : 3000);
      "reset": test_reset();
      "behind": test_behind();
      "dr20": test_dr20((count != 0) ? count : 16);
      "hold_corr": test_hold_corr();
      "hold_commit": test_hold_commit();
      "expire_seven": test_expire_seven();
      "admit_bound": test_admit_bound();
      "close_pair": test_close_pair();
      "reach_edge": test_reach_edge();
      "dispatch_corr": test_dispatch_corr();
      "bind_corr": test_bind_corr();
      "bind_idle": test_bind_idle();
      "bind_tie": test_bind_tie();
      "expire_ten": test_expire_ten();
      "same_cycle": test_same_cycle();
      "admit_bound_n2": test_admit_bound_n2();
      "admit_bound_short": test_admit_bound_short();
      "backlog": test_backlog();
      "drain_long": test_drain_long();
      "drain_off": test_drain_off();
      "drain_wait": test_drain_wait();
      "drain_lower": test_drain_lower();
      "drain_take": test_drain_take();
      "chain_mixed": test_chain_mixed();
      "finish_hold": test_finish_hold();
      "finish_prep": test_finish_prep();
      "finish_reenc": test_finish_reenc();
      "stored_charge": test_stored_charge();
      "least_charge": test_least_charge();
      "corr_lower": test_corr_lower();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    drain();
    begin
      int lost;
      lost = 0;
      foreach (words[i]) begin
        if (words[i].lost) begin
          lost++;
        end else if (!words[i].released || !words[i].done) begin
          fail($sformatf("word %0d not released or not freed", i));
        end
      end
      if (finals != words.size() - lost) begin
        fail($sformatf("%0d final events for %0d words", finals, words.size() - lost));
      end
    end

    $display("tb_brc_sched_soft: %0d words, %0d admitted, %0d refused", words.size(),
             admitted_count, refused_count);
    $display("tb_brc_sched_soft: backlog_fits checked in %0d cycles, %0d of them over the limit",
             fits_checks, over_cycles);
    $display("tb_brc_sched_soft: %0d corrector starts with their own word's reliabilities",
             corr_start_count);
    $display(
        "tb_brc_sched_soft: soft outcomes: %0d corrected, %0d failed, %0d integrity, %0d expired",
        corrected_count, failed_count, integrity_count, expired_count);
    $display("tb_brc_sched_soft: %0d aborts, %0d late messages of aborted jobs", abort_count,
             late_count);
    if (corrected_count > 0) begin
      $display("tb_brc_sched_soft: soft-corrected latency from the last input %0d to %0d cycles",
               soft_latency_min, soft_latency_max);
    end
    $display("tb_brc_sched_soft: smallest deadline margin %0d cycles, %0d misses", worst_slack,
             deadline_misses);
    $display("tb_brc_sched_soft: %0d cycles without a free slot, longest wait %0d", stall_cycles,
             max_stall);
    $display(
        "tb_brc_sched_soft: at most %0d jobs expired in one cycle, end at most %0d cycles after expiry",
        expire_burst_max, expire_end_max);
    $display(
        "tb_brc_sched_soft: jobs bound to each engine %p, %0d bindings and %0d admissions checked",
        engine_admits, binding_checks, admission_checks);
    if (finish_checks > 0) begin
      $display("tb_brc_sched_soft: %0d jobs finished at least %0d cycles before their estimates",
               finish_checks, finish_margin_min);
    end
    if (expire_end_max > EXPIRE_END_BOUND) begin
      fail(
          $sformatf(
          "a job ended %0d cycles after its expiry, more than %0d", expire_end_max, EXPIRE_END_BOUND
          ));
    end

    // Test goals
    case (test_name)
      "basic", "reset": begin
        if ((corrected_count < 2) || (failed_count != 2) || (integrity_count != 1)) begin
          fail("basic: outcomes differ from the plans");
        end
      end
      "dr17": begin
        if ((expired_count != 0) || (refused_count != 0)
            || (corrected_count != admitted_count)) begin
          fail("dr17: every failed word must be admitted and corrected");
        end
      end
      "dr19": begin
        if (last_corrected_word < int'(words.size() * 9 / 10)) begin
          fail($sformatf(
               "dr19: last soft correction at word %0d of %0d", last_corrected_word, words.size()));
        end
        if (max_stall > 0) begin
          fail("dr19: the input waited for a slot");
        end
      end
      "expiry": begin
        if ((expired_count == 0) || (corrected_count == 0) || (late_count == 0)) begin
          fail("expiry: the sweep must see both outcomes and late messages");
        end
      end
      "dr20": begin
        if ((expired_count != 1) || (corrected_count != admitted_count - 1)) begin
          fail("dr20: every admitted job but the one behind the backlog must be corrected");
        end
      end
      "saturate": begin
        if ((expired_count == 0) || (corrected_count == 0)) begin
          fail("saturate: expected both corrections and expiries");
        end
      end
      "random": begin
        foreach (engine_admits[e]) begin
          if (engine_admits[e] == 0) begin
            fail($sformatf("random: no job was bound to engine %0d", e));
          end
        end
      end
      "drain_long", "drain_off", "drain_wait": begin
        if (over_cycles == 0) begin
          fail($sformatf("%s: Y never went over the limit", test_name));
        end
      end
      "reserve": begin
        if ((expired_count == 0) || (max_stall > 0)) begin
          fail("reserve: expected reserve expiries and no wait for a slot");
        end
      end
      default: begin
      end
    endcase

    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL %0d errors", errors);
    end
    $finish;
  end

endmodule : tb_brc_sched_soft
