// Interpolator and root counter testbench

module tb_brc_interp
  import brc_pkg::*;
  import brc_soft_pkg::*;
  import brc_model_pkg::*;
#(
    parameter int P = 8
);

  localparam int LOG_P = $clog2(P);
  localparam int COEF = SNAP_COEF;
  localparam int GF_ORDER = 1023;
  localparam int DEG_NONE = 63;

  // Allowances beyond the timing formulas. The bound on the last snapshot leaves room for the
  // load of the first points and the output register. After an abort is sampled, the load
  // buffer must be free and a waiting job started within three cycles.
  localparam int PIPE_SLACK = 16;
  localparam int START_GAP = 25;
  localparam int ABORT_FREE = 3;
  localparam int DONE_LAG = 2;

  // Point sets
  localparam int KIND_RANDOM = 0;
  localparam int KIND_CURVE = 1;
  localparam int KIND_ZERO = 2;
  localparam int KIND_FAR = 3;
  localparam int KIND_LLR = 4;
  localparam int KIND_CHANNEL = 5;
  localparam int KINDS = 6;

  // Abort phases
  localparam int PH_NONE = 0;
  localparam int PH_LOAD = 1;
  localparam int PH_READY = 2;
  localparam int PH_FORWARD = 3;
  localparam int PH_ITER = 4;
  localparam int PH_ROOTS = 5;
  localparam int PH_DECISION = 6;
  localparam int PHASES = 7;

  function automatic string kind_name(input int kind);
    case (kind)
      KIND_RANDOM: return "random";
      KIND_CURVE: return "curve";
      KIND_ZERO: return "zero";
      KIND_FAR: return "far";
      KIND_LLR: return "llr";
      default: return "channel";
    endcase
  endfunction

  function automatic string phase_name(input int phase);
    case (phase)
      PH_LOAD: return "loading";
      PH_READY: return "ready";
      PH_FORWARD: return "first vector";
      PH_ITER: return "iteration";
      PH_ROOTS: return "root count";
      PH_DECISION: return "decision wait";
      default: return "none";
    endcase
  endfunction

  // Clock, reset and cycle count
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int   cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Units under test
  logic                  abort_valid = 1'b0;
  brc_job_tag_t          abort_job = '0;
  logic                  pt_wr_valid = 1'b0;
  brc_point_t            pt_wr = '0;
  logic                  load_done = 1'b0;
  brc_job_tag_t          load_job = '0;
  logic                  load_free;
  logic                  start_valid = 1'b0;
  logic                  start_ready;
  brc_soft_job_t         start_job = '0;
  logic                  done_valid;
  brc_job_tag_t          done_job;
  logic          [P-1:0] snap_valid;
  logic          [P-1:0] snap_ready;
  brc_snap_t     [P-1:0] snap;
  logic          [P-1:0] stop;
  logic                  dec_valid;
  logic                  dec_ready = 1'b0;
  brc_decision_t         dec;
  logic                  job_start;

  assign job_start = start_valid && start_ready;

  brc_interp #(
      .P(P)
  ) u_interp (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .abort_valid_i(abort_valid),
      .abort_job_i  (abort_job),
      .pt_wr_valid_i(pt_wr_valid),
      .pt_wr_i      (pt_wr),
      .load_done_i  (load_done),
      .load_job_i   (load_job),
      .load_free_o  (load_free),
      .start_valid_i(start_valid),
      .start_ready_o(start_ready),
      .start_i      (start_job),
      .done_valid_o (done_valid),
      .done_job_o   (done_job),
      .snap_valid_o (snap_valid),
      .snap_ready_i (snap_ready),
      .snap_o       (snap),
      .stop_i       (stop)
  );

  brc_psel #(
      .P(P)
  ) u_psel (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .abort_valid_i(abort_valid),
      .abort_job_i  (abort_job),
      .job_start_i  (job_start),
      .job_i        (start_job),
      .snap_valid_i (snap_valid),
      .snap_ready_o (snap_ready),
      .snap_i       (snap),
      .stop_o       (stop),
      .dec_valid_o  (dec_valid),
      .dec_ready_i  (dec_ready),
      .dec_o        (dec)
  );

  // One job with its points, expected results and what was seen of it
  class interp_job;
    int            number;
    int            kind;
    brc_soft_job_t info;
    int            n;
    int            parity;
    int            rho;
    int            npts;
    int            eta_job;
    int            vectors;
    int            group;
    int            interpolators;
    int            pos             [48];
    int            y_hard          [48];
    int            y_second        [48];

    // Expected, index by index
    bit            exp_pass        [];
    int            exp_deg         [];
    int            exp_q0          [];
    int            exp_q1          [];
    int            pass_index;

    // Abort plan and outcome
    int            abort_plan;
    int            abort_phase;
    int            abort_trigger;
    int            abort_edge;
    bit            aborted;

    // Progress, as edge numbers (-1 when not yet)
    int            load_edge;
    int            start_edge;
    int            done_edge;
    int            dec_edge;
    int            dec_seen_edge;
    int            first_snap_edge;
    int            last_snap_edge;
    int            next_start_edge;
    int            done_count;
    int            snap_total;
    bit            dumped;
    bit            seen_valid      [];
    int            snap_count      [];
    int            snap_first      [];
    int            snap_last       [];
    int            snap_gap_max    [];
    bit            stopped         [];

    function new(input int interpolators_max);
      snap_count = new[interpolators_max];
      snap_first = new[interpolators_max];
      snap_last = new[interpolators_max];
      snap_gap_max = new[interpolators_max];
      stopped = new[interpolators_max];
      foreach (snap_count[g]) begin
        snap_count[g] = 0;
        snap_first[g] = -1;
        snap_last[g] = -1;
        snap_gap_max[g] = 0;
        stopped[g] = 1'b0;
      end
      pass_index = -1;
      abort_plan = PH_NONE;
      abort_phase = PH_NONE;
      abort_trigger = -1;
      abort_edge = -1;
      aborted = 1'b0;
      load_edge = -1;
      start_edge = -1;
      done_edge = -1;
      dec_edge = -1;
      dec_seen_edge = -1;
      first_snap_edge = -1;
      last_snap_edge = -1;
      next_start_edge = -1;
      done_count = 0;
      snap_total = 0;
      dumped = 1'b0;
    endfunction
  endclass

  // Settings
  int seed;
  int jobs_total;
  int code_n[$];
  int code_k[$];
  int eta_list[$];
  int rho_list[$];
  int kind_list[$];
  int abort_pct;
  int dec_delay_max;
  int start_delay_max;
  bit perf;
  bit need_phases;
  bit trace;

  // Job queues and the state of each port
  interp_job jobs[$];
  interp_job by_tag[int];
  interp_job load_cur;
  int load_point;
  int load_wait;
  interp_job ready_job;
  int start_wait;
  interp_job running_job;
  interp_job dec_job_pending;
  int dec_wait;
  int jobs_loaded = 0;
  int jobs_finished = 0;
  int next_plan = PH_LOAD;
  int expect_free_by = -1;
  int expect_start_by = -1;
  bit abort_now = 1'b0;
  bit running = 1'b0;

  // Outputs seen in the previous cycle, for the hold checks
  logic [P-1:0] snap_valid_q = '0;
  logic [P-1:0] snap_taken_q = '0;
  logic [P-1:0] stop_q = '0;
  brc_snap_t [P-1:0] snap_q;
  logic dec_valid_q = 1'b0;
  logic dec_taken_q = 1'b0;
  brc_decision_t dec_q;

  // Figures
  int errors = 0;
  int snaps_checked = 0;
  int decisions = 0;
  int passes = 0;
  int model_checks = 0;
  int restarts_checked = 0;
  int frees_checked = 0;
  int phase_hits[PHASES];
  int partner_xdeg_max = -1;
  int partner_q1deg_max = -1;
  int partner_npts = 0;
  int interp_worst = 0;
  int interp_worst_bound = -1;
  string interp_worst_code;
  int decision_worst = 0;
  int decision_worst_bound = -1;
  string decision_worst_code;
  int interval_worst = 0;
  int interval_worst_bound = -1;
  real pace_worst = 0.0;
  int pace_worst_target = 0;
  int pace_gap_worst = 0;
  string pace_worst_code;
  int kind_count[KINDS];

  function automatic void fail(input string msg);
    errors++;
    $display("[%0d] ERROR: %s", cycle, msg);
    if (errors > 20) begin
      $display("FAIL: too many errors");
      $finish;
    end
  endfunction

  // Print a failing job once, so that it can be run again on its own
  function automatic void job_fail(input interp_job job, input string msg);
    if (job != null && !job.dumped) begin
      job.dumped = 1'b1;
      $display("[%0d] case: %s n %0d parity %0d rho %0d points %0d eta_job %0d rec %0d", cycle,
               job_name(job), job.n, job.parity, job.rho, job.npts, job.eta_job, job.info.rec);
      for (int j = 0; j < job.npts; j++) begin
        $display("[%0d] case:   point %0d pos %0d y_hard %0d y_second %0d", cycle, j, job.pos[j],
                 job.y_hard[j], job.y_second[j]);
      end
    end
    fail(msg);
  endfunction

  // Field arithmetic, independent of the model and the design
  int gf_exp[2*GF_ORDER];
  int gf_log[1024];

  function automatic void build_field();
    int x;
    x = 1;
    for (int e = 0; e < GF_ORDER; e++) begin
      gf_exp[e] = x;
      gf_exp[e+GF_ORDER] = x;
      gf_log[x] = e;
      x = x << 1;
      if ((x & 1024) != 0) x = x ^ 'h409;
    end
    gf_log[0] = 0;
  endfunction

  function automatic int gmul(input int a, input int b);
    if (a == 0 || b == 0) return 0;
    return gf_exp[gf_log[a]+gf_log[b]];
  endfunction

  function automatic int ginv(input int a);
    return gf_exp[GF_ORDER-gf_log[a]];
  endfunction

  function automatic int alpha(input int e);
    return gf_exp[e%GF_ORDER];
  endfunction

  function automatic int gray_of(input int t);
    return t ^ (t >> 1);
  endfunction

  function automatic int ceil_div(input int a, input int b);
    return (a + b - 1) / b;
  endfunction

  // Iteration length and the interpolation bound of a job
  function automatic int step_cycles(input interp_job job);
    return ceil_div(job.npts + 2, 2) + 4;
  endfunction

  function automatic int walk_pace(input interp_job job);
    int d;
    int roots;
    d = step_cycles(job);
    roots = ceil_div(job.n, PSEL_LANES);
    return (d > roots) ? d : roots;
  endfunction

  function automatic int interp_bound(input interp_job job);
    return (job.npts + 2) * (job.npts + 2) / 4 + 4 * job.npts + 31 +
        (job.group - 1) * walk_pace(job);
  endfunction

  // The last root count and the decision follow the interpolators within this many cycles
  function automatic int decision_bound(input interp_job job);
    return interp_bound(job) + ceil_div(job.n, PSEL_LANES) + 16;
  endfunction

  function automatic string job_name(input interp_job job);
    return $sformatf(
        "job %0d tag %0d.%0d (%0d,%0d) N %0d eta %0d %s",
        job.number,
        job.info.job.gen,
        job.info.job.id,
        job.n,
        job.n - job.parity,
        job.npts,
        job.eta_job,
        kind_name(
            job.kind
        )
    );
  endfunction

  function automatic int tag_key(input brc_job_tag_t tag);
    return int'(tag);
  endfunction

  // Normalize a coefficient pair like the model: the leading coefficient of the polynomial of
  // higher degree becomes one, q0 on equal degree
  function automatic void normalize(inout int q0[COEF], inout int q1[COEF]);
    int d0;
    int d1;
    int scale;
    d0 = -1;
    d1 = -1;
    for (int j = 0; j < COEF; j++) begin
      if (q0[j] != 0) d0 = j;
      if (q1[j] != 0) d1 = j;
    end
    if (d0 < 0 && d1 < 0) return;
    scale = ginv((d0 >= d1) ? q0[d0] : q1[d1]);
    for (int j = 0; j < COEF; j++) begin
      q0[j] = gmul(q0[j], scale);
      q1[j] = gmul(q1[j], scale);
    end
  endfunction

  function automatic int poly_value(input int q[COEF], input int x);
    int acc;
    acc = 0;
    for (int j = COEF - 1; j >= 0; j--) acc = gmul(acc, x) ^ q[j];
    return acc;
  endfunction

  // Count roots over alpha^0 .. alpha^(n-1) with the testbench's own arithmetic
  function automatic bit accepts(input int q1[COEF], input int n, input int npts);
    int deg;
    int roots;
    deg = -1;
    for (int j = 0; j < COEF; j++) if (q1[j] != 0) deg = j;
    if (deg < 0 || deg > npts / 2) return 1'b0;
    roots = 0;
    for (int i = 0; i < n; i++) if (poly_value(q1, alpha(i)) == 0) roots++;
    return roots == deg;
  endfunction

  function automatic void vector_points(input interp_job job, input int t, output int y[48]);
    int mask;
    mask = gray_of(t);
    for (int j = 0; j < 48; j++) begin
      y[j] = 0;
      if (j < job.npts) begin
        y[j] = (j < job.eta_job && ((mask >> j) & 1) != 0) ? job.y_second[j] : job.y_hard[j];
      end
    end
  endfunction

  // From-scratch minimal polynomial of every test vector
  function automatic void compute_expected(input interp_job job);
    int y[48];
    int q0[MODEL_COEF_LEN];
    int q1[MODEL_COEF_LEN];
    int wdeg[2];
    int q1_deg[2];
    int x_deg[2];
    int a0[COEF];
    int a1[COEF];
    int best;
    int roots;
    int pass;
    int partner;

    job.exp_pass = new[job.vectors];
    job.exp_deg = new[job.vectors];
    job.exp_q0 = new[job.vectors * COEF];
    job.exp_q1 = new[job.vectors * COEF];
    job.seen_valid = new[job.vectors];
    job.pass_index = -1;
    for (int t = 0; t < job.vectors; t++) begin
      vector_points(job, t, y);
      best = brc_model_interp_points(job.npts, job.pos, y, q0, q1, wdeg, q1_deg, x_deg);
      if (best < 0) begin
        job_fail(job, $sformatf("%s: model refused the point list", job_name(job)));
        return;
      end
      pass = brc_model_accept_points(job.n, job.npts, q1, roots);
      if (wdeg[0] + wdeg[1] > job.npts - 1) begin
        job_fail(job, $sformatf(
                 "%s index %0d: weighted degrees %0d and %0d exceed N - 1",
                 job_name(
                     job
                 ),
                 t,
                 wdeg[0],
                 wdeg[1]
                 ));
      end
      for (int j = COEF; j < MODEL_COEF_LEN; j++) begin
        if (q0[j] != 0 || q1[j] != 0) begin
          job_fail(job, $sformatf(
                   "%s index %0d: minimal polynomial reaches x^%0d, beyond a snapshot",
                   job_name(
                       job
                   ),
                   t,
                   j
                   ));
          break;
        end
      end

      // Partner degree, which sizes the polynomial RAMs
      partner = 1 - best;
      if (x_deg[partner] > partner_xdeg_max) begin
        partner_xdeg_max = x_deg[partner];
        partner_npts = job.npts;
      end
      if (q1_deg[partner] > partner_q1deg_max) partner_q1deg_max = q1_deg[partner];
      if (x_deg[partner] > COEF_MAX - 1 || x_deg[best] > COEF_MAX - 1) begin
        job_fail(
            job, $sformatf(
            "%s index %0d: x-degree %0d beyond the polynomial RAM", job_name(job), t, x_deg[partner]
            ));
      end

      // Check the result through every point with the testbench's own arithmetic
      for (int j = 0; j < COEF; j++) begin
        a0[j] = q0[j];
        a1[j] = q1[j];
      end
      for (int j = 0; j < job.npts; j++) begin
        int x;
        x = alpha(job.pos[j]);
        if ((poly_value(a0, x) ^ gmul(y[j], poly_value(a1, x))) != 0) begin
          job_fail(job, $sformatf(
                   "%s index %0d: model polynomial misses point %0d", job_name(job), t, j));
          break;
        end
      end

      job.exp_pass[t] = (pass == 1);
      job.exp_deg[t]  = (q1_deg[best] < 0) ? DEG_NONE : q1_deg[best];
      for (int j = 0; j < COEF; j++) begin
        job.exp_q0[t*COEF+j] = q0[j];
        job.exp_q1[t*COEF+j] = q1[j];
      end
      job.seen_valid[t] = 1'b0;
      if (pass == 1 && job.pass_index < 0) begin
        job.pass_index = t;
        if (!accepts(a1, job.n, job.npts)) begin
          job_fail(
              job, $sformatf(
              "%s index %0d: model accepts, root count of the testbench does not", job_name(job), t
              ));
        end
      end
    end
    if (job.pass_index != 0) begin
      for (int j = 0; j < COEF; j++) a1[j] = job.exp_q1[j];
      if (accepts(a1, job.n, job.npts)) begin
        job_fail(job, $sformatf(
                 "%s index 0: testbench root count accepts, model does not", job_name(job)));
      end
    end
  endfunction

  // Distinct random positions below n
  function automatic void pick_positions(input int n, input int count, output int pos[48],
                                         inout bit used[512]);
    for (int j = 0; j < 48; j++) pos[j] = 0;
    for (int j = 0; j < count; j++) begin
      int p;
      do p = $urandom_range(n - 1, 0); while (used[p]);
      used[p] = 1'b1;
      pos[j]  = p;
    end
  endfunction

  function automatic int other_symbol(input int value);
    return value ^ $urandom_range(1023, 1);
  endfunction

  // Points on y = f(x) / g(x), where g has its roots at chosen exponents
  function automatic void curve_points(input interp_job job, input int roots[$], input int f_deg);
    int f[COEF];
    int g[COEF];
    for (int j = 0; j < COEF; j++) begin
      f[j] = (j <= f_deg) ? $urandom_range(1023, 0) : 0;
      g[j] = (j == 0) ? 1 : 0;
    end
    f[f_deg] = $urandom_range(1023, 1);
    foreach (roots[r]) begin
      int a;
      a = alpha(roots[r]);
      for (int j = COEF - 1; j >= 1; j--) g[j] = g[j-1] ^ gmul(g[j], a);
      g[0] = gmul(g[0], a);
    end
    for (int j = 0; j < job.npts; j++) begin
      int x;
      x = alpha(job.pos[j]);
      job.y_hard[j] = gmul(poly_value(f, x), ginv(poly_value(g, x)));
    end
  endfunction

  // Synthetic point sets
  function automatic void synthetic_points(input interp_job job);
    bit used [512];
    int roots[  $];
    for (int i = 0; i < 512; i++) used[i] = 1'b0;
    pick_positions(job.n, job.npts, job.pos, used);
    for (int j = 0; j < 48; j++) begin
      job.y_hard[j]   = 0;
      job.y_second[j] = 0;
    end
    case (job.kind)
      KIND_CURVE: begin
        int count;
        int wrong;
        int stray;
        count = $urandom_range(job.npts / 2, 0);
        for (int r = 0; r < count; r++) begin
          int p;
          do p = $urandom_range(job.n - 1, 0); while (used[p]);
          used[p] = 1'b1;
          roots.push_back(p);
        end
        curve_points(job, roots, (count > 0) ? $urandom_range(count - 1, 0) : 0);

        // Move some ranked points off the curve and leave their second symbol on it
        wrong = $urandom_range(60, 0);
        for (int j = 0; j < job.npts; j++) begin
          job.y_second[j] = other_symbol(job.y_hard[j]);
          if (j < job.eta_job && $urandom_range(99, 0) < wrong) begin
            job.y_second[j] = job.y_hard[j];
            job.y_hard[j]   = other_symbol(job.y_second[j]);
          end
        end
        stray = (job.npts > job.eta_job) ? $urandom_range(2, 0) : 0;
        for (int s = 0; s < stray; s++) begin
          int j;
          j = $urandom_range(job.npts - 1, job.eta_job);
          job.y_hard[j] = other_symbol(job.y_hard[j]);
          job.y_second[j] = other_symbol(job.y_hard[j]);
        end
      end
      KIND_ZERO: begin
        for (int j = 0; j < job.npts; j++) job.y_second[j] = $urandom_range(1023, 1);
      end
      KIND_FAR: begin
        // Roots beyond alpha^(n-1) keep q1 from passing while its degree stays low
        int count;
        count = $urandom_range(2, 1);
        for (int r = 0; r < count; r++) roots.push_back($urandom_range(GF_ORDER - 1, job.n));
        curve_points(job, roots, $urandom_range(1, 0));
        for (int j = 0; j < job.npts; j++) job.y_second[j] = other_symbol(job.y_hard[j]);
      end
      default: begin
        for (int j = 0; j < job.npts; j++) begin
          job.y_hard[j]   = $urandom_range(1023, 0);
          job.y_second[j] = other_symbol(job.y_hard[j]);
        end
      end
    endcase
  endfunction

  // LLR word with chosen weak symbols: errors whose weakest bit is the wrong one, decoys and
  // erasures (two bits below the threshold of 2)
  function automatic void craft_llr(input int n, input int k, input int rho, output int llr[5120]);
    int msg[512];
    int cw[512];
    bit used[512];
    int par;
    int errors_weak;
    int errors_strong;
    int decoys;
    par = n - k;
    for (int i = 0; i < 512; i++) begin
      msg[i]  = (i < k) ? $urandom_range(1023, 0) : 0;
      used[i] = 1'b0;
    end
    void'(brc_model_encode(n, k, msg, cw));
    for (int t = 0; t < 5120; t++) llr[t] = 15;
    for (int i = 0; i < n; i++) begin
      for (int b = 0; b < SYM_W; b++) begin
        int mag;
        mag = $urandom_range(15, 8);
        llr[SYM_W*i+b] = (((cw[i] >> b) & 1) != 0) ? -mag : mag;
      end
    end
    errors_weak =
        $urandom_range((par - rho) / 2 + 4, (par - rho) / 2 > 2 ? (par - rho) / 2 - 2 : 0);
    errors_strong = $urandom_range(2, 0);
    decoys = $urandom_range(par / 2, 0);
    for (int e = 0; e < rho + errors_weak + errors_strong + decoys; e++) begin
      int p;
      int b;
      if (e >= n) break;
      do p = $urandom_range(n - 1, 0); while (used[p]);
      used[p] = 1'b1;
      b = $urandom_range(SYM_W - 1, 0);
      if (e < rho) begin
        int b2;
        b2 = (b + 1) % SYM_W;
        llr[SYM_W*p+b] = $urandom_range(1, 0) ? -1 : 1;
        llr[SYM_W*p+b2] = 0;
      end else if (e < rho + errors_weak) begin
        int mag;
        mag = $urandom_range(6, 3);
        llr[SYM_W*p+b] = (((cw[p] >> b) & 1) != 0) ? mag : -mag;
        // Sometimes another bit is weaker, so the second symbol is wrong too
        if ($urandom_range(5, 0) == 0) begin
          int b2;
          b2 = (b + 3) % SYM_W;
          llr[SYM_W*p+b2] = (((cw[p] >> b2) & 1) != 0) ? -2 : 2;
        end
      end else if (e < rho + errors_weak + errors_strong) begin
        llr[SYM_W*p+b] = -llr[SYM_W*p+b];
      end else begin
        int mag;
        mag = $urandom_range(7, 2);
        llr[SYM_W*p+b] = (((cw[p] >> b) & 1) != 0) ? -mag : mag;
      end
    end
  endfunction

  // Points of an LLR word as brc_reenc forms them, through the model
  function automatic bit llr_points(input interp_job job, input int eta, input int thresh,
                                    input int llr[5120]);
    int point_pos[48];
    int point_y[48];
    int flip_pos[48];
    int flip_y[48];
    int k;
    int count;
    k = job.n - job.parity;
    count = brc_model_reenc_points(job.n, k, eta, thresh, llr, 0, point_pos, point_y);
    if (count < 1) return 1'b0;
    job.npts = count;
    job.rho = job.parity - count;
    job.eta_job = brc_model_eta_job(job.n, k, eta, job.rho);
    if (job.eta_job != ((eta < count) ? eta : count)) begin
      fail($sformatf("model eta_job %0d differs from min(%0d, %0d)", job.eta_job, eta, count));
    end
    for (int j = 0; j < 48; j++) begin
      job.pos[j] = point_pos[j];
      job.y_hard[j] = point_y[j];
      job.y_second[j] = (j < count) ? other_symbol(point_y[j]) : 0;
    end

    // The second symbol of rank r comes from the index whose mask is 1 << r
    for (int r = 0; r < job.eta_job; r++) begin
      int t;
      t = (1 << (r + 1)) - 1;
      void'(brc_model_reenc_points(job.n, k, eta, thresh, llr, t, flip_pos, flip_y));
      for (int j = 0; j < count; j++) begin
        if (flip_pos[j] != point_pos[j] || (j != r && flip_y[j] != point_y[j])) begin
          fail($sformatf("model points of index %0d differ from index 0 outside rank %0d", t, r));
          break;
        end
      end
      job.y_second[r] = flip_y[r];
      if (flip_y[r] == point_y[r]) fail($sformatf("rank %0d second symbol equals the hard one", r));
    end
    return 1'b1;
  endfunction

  // Compare the point-list interpolation with the model's own LLR path
  function automatic void llr_crosscheck(input interp_job job, input int eta, input int thresh,
                                         input int llr[5120]);
    int q0[49];
    int q1[49];
    int roots;
    int ret;
    int checks[$];
    int word_out[512];
    int tv_index;
    int err_count;
    int eta_job;
    int k;
    k = job.n - job.parity;
    checks.push_back(0);
    checks.push_back($urandom_range(job.vectors - 1, 0));
    if (job.pass_index > 0) checks.push_back(job.pass_index);
    foreach (checks[c]) begin
      int t;
      t   = checks[c];
      ret = brc_model_interp_vector(job.n, k, eta, thresh, llr, t, q0, q1, roots);
      model_checks++;
      if (ret != int'(job.exp_pass[t])) begin
        job_fail(job, $sformatf(
                 "%s index %0d: LLR path pass %0d, point path %0d",
                 job_name(
                     job
                 ),
                 t,
                 ret,
                 job.exp_pass[t]
                 ));
      end
      for (int j = 0; j < 49; j++) begin
        int e0;
        int e1;
        e0 = (j < COEF) ? job.exp_q0[t*COEF+j] : 0;
        e1 = (j < COEF) ? job.exp_q1[t*COEF+j] : 0;
        if (q0[j] != e0 || q1[j] != e1) begin
          job_fail(job, $sformatf(
                   "%s index %0d: LLR path polynomial differs at x^%0d", job_name(job), t, j));
          break;
        end
      end
    end
    ret = brc_model_soft_decode(job.n, k, eta, thresh, llr, word_out, tv_index, err_count, eta_job);
    if (ret == 1 && tv_index != job.pass_index) begin
      job_fail(job, $sformatf(
               "%s: model decoder chose index %0d, first pass is %0d",
               job_name(
                   job
               ),
               tv_index,
               job.pass_index
               ));
    end
  endfunction

  function automatic interp_job make_job(input int number);
    interp_job job;
    int pick;
    int k;
    int eta;
    int thresh;
    int llr[5120];
    bit made;

    job = new(P);
    job.number = number;
    pick = $urandom_range(code_n.size() - 1, 0);
    job.n = code_n[pick];
    k = code_k[pick];
    job.parity = job.n - k;
    job.kind = kind_list[$urandom_range(kind_list.size()-1, 0)];
    eta = eta_list[$urandom_range(eta_list.size()-1, 0)];
    if (eta > job.parity) eta = job.parity;
    job.rho = rho_list[$urandom_range(rho_list.size()-1, 0)];
    if (job.rho >= job.parity) job.rho = job.parity - 1;

    made = 1'b0;
    if (job.kind == KIND_LLR) begin
      thresh = 2;
      for (int attempt = 0; attempt < 8 && !made; attempt++) begin
        craft_llr(job.n, k, job.rho, llr);
        made = llr_points(job, eta, thresh, llr);
      end
    end else if (job.kind == KIND_CHANNEL) begin
      for (int attempt = 0; attempt < 16 && !made; attempt++) begin
        int msg[512];
        int cw[512];
        int hard[512];
        int rel[512];
        int weak_bit[512];
        int erased[512];
        int word_out[512];
        int err_count;
        int rho;
        int verdict;
        for (int i = 0; i < 512; i++) msg[i] = (i < k) ? $urandom_range(1023, 0) : 0;
        void'(brc_model_encode(job.n, k, msg, cw));
        void'(brc_model_channel(
            $urandom, MODEL_CHANNEL_AWGN, $urandom_range(640, 540), 0, job.n, k, cw, llr
        ));
        thresh = $urandom_range(2, 1);
        brc_model_metrics(job.n, thresh, llr, hard, rel, weak_bit, erased);
        verdict = brc_model_hard_decode(job.n, k, hard, erased, word_out, err_count, rho);

        // Keep words that the hard decoder fails, and take any word at the end
        if (verdict == MODEL_FAILED || attempt == 15) made = llr_points(job, eta, thresh, llr);
      end
    end
    if (!made) begin
      if (job.kind == KIND_LLR || job.kind == KIND_CHANNEL) job.kind = KIND_RANDOM;
      job.npts = job.parity - job.rho;
      job.eta_job = (eta < job.npts) ? eta : job.npts;
      synthetic_points(job);
    end

    job.vectors = 1 << job.eta_job;
    job.group = (job.vectors > P) ? job.vectors / P : 1;
    job.interpolators = (job.vectors < P) ? job.vectors : P;
    job.info = '0;
    job.info.job.id = JOB_W'(number % 64);
    job.info.job.gen = GEN_W'(number / 64);
    job.info.rec = REC_W'($urandom_range(REC_ENTRIES_MAX - 1, 0));
    job.info.n = N_W'(job.n);
    job.info.parity = PAR_W'(job.parity);
    job.info.rho = PAR_W'(job.rho);
    job.info.points = PTS_W'(job.npts);
    job.info.eta_job = ETA_W'(job.eta_job);
    compute_expected(job);
    if (made) llr_crosscheck(job, eta, thresh, llr);
    kind_count[job.kind]++;

    // Give every phase its turn among the jobs with an abort
    if (abort_pct > 0 && $urandom_range(99, 0) < abort_pct) begin
      job.abort_plan = next_plan;
      next_plan = (next_plan == PH_DECISION) ? PH_LOAD : next_plan + 1;
      case (job.abort_plan)
        PH_LOAD: job.abort_trigger = $urandom_range(job.npts - 1, 0);
        PH_READY: job.abort_trigger = $urandom_range(20, 1);
        PH_FORWARD: job.abort_trigger = $urandom_range(job.npts * step_cycles(job) - 2, 2);
        PH_ITER: begin
          int span;
          span = (job.group - 1) * walk_pace(job);
          job.abort_trigger = job.npts * step_cycles(job) +
              ((span > 2) ? $urandom_range(span - 1, 1) : 1);
        end
        PH_ROOTS: job.abort_trigger = $urandom_range(3, 0);
        default: job.abort_trigger = $urandom_range(30, 0);
      endcase
    end
    by_tag[tag_key(job.info.job)] = job;
    return job;
  endfunction

  // Send an abort and note the phase the job was in
  function automatic void send_abort(input interp_job job);
    int phase;
    if (job == load_cur) phase = PH_LOAD;
    else if (job == ready_job) phase = PH_READY;
    else if (job.dec_seen_edge >= 0) phase = PH_DECISION;
    else if (job.done_count > 0) phase = PH_ROOTS;
    else if (job.first_snap_edge < 0) phase = PH_FORWARD;
    else phase = PH_ITER;
    abort_now = 1'b1;
    abort_valid <= 1'b1;
    abort_job   <= job.info.job;
    job.aborted = 1'b1;
    job.abort_edge = cycle + 1;
    job.abort_phase = phase;
    phase_hits[phase]++;
    $display("[%0d] %s: abort in phase %s (planned %s)", cycle, job_name(job), phase_name(phase),
             phase_name(job.abort_plan));
    if (phase == PH_READY) expect_free_by = job.abort_edge + ABORT_FREE;
    if ((phase == PH_FORWARD || phase == PH_ITER) && ready_job != null && start_valid) begin
      expect_start_by = job.abort_edge + ABORT_FREE;
      restarts_checked++;
    end
    if (phase == PH_READY) frees_checked++;
    if (job == running_job) running_job = null;
    jobs_finished++;
  endfunction

  function automatic interp_job job_of(input brc_job_tag_t tag);
    if (!by_tag.exists(tag_key(tag))) return null;
    return by_tag[tag_key(tag)];
  endfunction

  // A job that is gone may show its outputs in the cycle of the abort, never later
  function automatic bit stale(input interp_job job, input string what);
    if (job == null) begin
      job_fail(job, $sformatf("%s of an unknown job", what));
      return 1'b1;
    end
    if (job.aborted && cycle > job.abort_edge) begin
      job_fail(job, $sformatf("%s: %s after its abort at %0d", job_name(job), what, job.abort_edge
               ));
      return 1'b1;
    end
    if (job.start_edge < 0 || cycle <= job.start_edge) begin
      job_fail(job, $sformatf("%s: %s before its start", job_name(job), what));
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Snapshot of interpolator g, seen valid in this cycle
  function automatic void check_snapshot(input int g, input bit taken);
    interp_job job;
    int t;
    int expect_index;
    int q0[COEF];
    int q1[COEF];
    job = job_of(snap[g].job);
    if (stale(job, $sformatf("snapshot of interpolator %0d", g))) return;
    t = int'(snap[g].index);
    if (t < job.vectors) job.seen_valid[t] = 1'b1;
    if (!taken) return;

    // Walk order
    expect_index = g * job.group + job.snap_count[g];
    if (g >= job.interpolators) begin
      job_fail(job, $sformatf("%s: snapshot from idle interpolator %0d", job_name(job), g));
      return;
    end
    if (t != expect_index || job.snap_count[g] >= job.group) begin
      job_fail(job, $sformatf(
               "%s: interpolator %0d gave index %0d, walk expects %0d (range %0d..%0d)",
               job_name(
                   job
               ),
               g,
               t,
               expect_index,
               g * job.group,
               (g + 1) * job.group - 1
               ));
      return;
    end
    if (snap[g].last != (t == (g + 1) * job.group - 1)) begin
      job_fail(job, $sformatf(
               "%s: interpolator %0d index %0d last flag %0d", job_name(job), g, t, snap[g].last));
    end
    if (job.snap_last[g] >= 0 && cycle - job.snap_last[g] > job.snap_gap_max[g]) begin
      job.snap_gap_max[g] = cycle - job.snap_last[g];
    end
    if (job.snap_first[g] < 0) job.snap_first[g] = cycle;
    job.snap_last[g] = cycle;
    job.snap_count[g]++;
    job.snap_total++;
    if (job.first_snap_edge < 0) job.first_snap_edge = cycle;
    job.last_snap_edge = cycle;

    // Polynomial against the from-scratch result
    for (int j = 0; j < COEF; j++) begin
      q0[j] = int'(snap[g].q0[j]);
      q1[j] = int'(snap[g].q1[j]);
    end
    normalize(q0, q1);
    snaps_checked++;
    if (int'(snap[g].q1_deg) != job.exp_deg[t]) begin
      job_fail(job, $sformatf(
               "%s: index %0d q1 degree %0d, expected %0d",
               job_name(
                   job
               ),
               t,
               snap[g].q1_deg,
               job.exp_deg[t]
               ));
    end
    for (int j = 0; j < COEF; j++) begin
      if (q0[j] != job.exp_q0[t*COEF+j] || q1[j] != job.exp_q1[t*COEF+j]) begin
        fail($sformatf(
             "%s: index %0d coefficient x^%0d is (q0 %0d, q1 %0d), expected (%0d, %0d) normalized",
             job_name(
                 job
             ),
             t,
             j,
             q0[j],
             q1[j],
             job.exp_q0[t*COEF+j],
             job.exp_q1[t*COEF+j]
             ));
        break;
      end
    end
  endfunction

  // Decision seen valid in this cycle
  function automatic void check_decision(input bit taken);
    interp_job job;
    int t;
    int q0[COEF];
    int q1[COEF];
    int needed;
    job = job_of(dec.job);
    if (stale(job, "decision")) return;
    if (job.dec_seen_edge < 0) begin
      job.dec_seen_edge = cycle;

      // Every index below the answer must have been offered before it
      needed = (job.pass_index >= 0) ? job.pass_index + 1 : job.vectors;
      for (int i = 0; i < needed; i++) begin
        if (!job.seen_valid[i]) begin
          job_fail(job, $sformatf("%s: decision before index %0d was offered", job_name(job), i));
          break;
        end
      end
      if (dec_job_pending != null && dec_job_pending != job) begin
        job_fail(job, $sformatf(
                 "%s: decision while %s still waits", job_name(job), job_name(dec_job_pending)));
      end
      if (!taken) dec_job_pending = job;

      // Decision latency
      if (decision_worst_bound < 0 || cycle - job.start_edge - decision_bound(
              job
          ) > decision_worst - decision_worst_bound) begin
        decision_worst = cycle - job.start_edge;
        decision_worst_bound = decision_bound(job);
        decision_worst_code =
            $sformatf("(%0d,%0d) N %0d eta %0d", job.n, job.n - job.parity, job.npts, job.eta_job);
      end
      if (perf && cycle - job.start_edge > decision_bound(job)) begin
        job_fail(job, $sformatf(
                 "%s: decision %0d cycles after the start, bound %0d",
                 job_name(
                     job
                 ),
                 cycle - job.start_edge,
                 decision_bound(
                     job
                 )
                 ));
      end
    end
    if (!taken) return;
    if (job.dec_edge >= 0) begin
      job_fail(job, $sformatf("%s: second decision", job_name(job)));
      return;
    end
    job.dec_edge = cycle;
    decisions++;
    if (dec.pass != (job.pass_index >= 0)) begin
      job_fail(job, $sformatf(
               "%s: decision pass %0d, expected %s",
               job_name(
                   job
               ),
               dec.pass,
               (job.pass_index >= 0) ? $sformatf(
                   "index %0d", job.pass_index
               ) : "no pass"
               ));
    end else if (dec.pass) begin
      passes++;
      t = job.pass_index;
      for (int j = 0; j < COEF; j++) begin
        q0[j] = int'(dec.q0[j]);
        q1[j] = int'(dec.q1[j]);
      end
      normalize(q0, q1);
      if (int'(dec.index) != t) begin
        job_fail(job, $sformatf("%s: decision index %0d, expected %0d", job_name(job), dec.index, t
                 ));
      end else if (int'(dec.q1_deg) != job.exp_deg[t]) begin
        job_fail(
            job, $sformatf(
            "%s: decision q1 degree %0d, expected %0d", job_name(job), dec.q1_deg, job.exp_deg[t]));
      end else begin
        for (int j = 0; j < COEF; j++) begin
          if (q0[j] != job.exp_q0[t*COEF+j] || q1[j] != job.exp_q1[t*COEF+j]) begin
            job_fail(job, $sformatf("%s: decision coefficient x^%0d differs", job_name(job), j));
            break;
          end
        end
      end
    end
    $display("[%0d] %s: %s, done at +%0d, decision at +%0d (bound %0d)", cycle, job_name(job),
             dec.pass ? $sformatf("pass at index %0d", dec.index) : "no pass",
             job.done_edge - job.start_edge, cycle - job.start_edge, interp_bound(job));
    finish_job(job);
  endfunction

  // Timing figures of a job that ran to its decision
  function automatic void finish_job(input interp_job job);
    int cycles;
    int bound;
    string code;
    jobs_finished++;
    if (job == dec_job_pending) dec_job_pending = null;
    code = $sformatf("(%0d,%0d) N %0d eta %0d", job.n, job.n - job.parity, job.npts, job.eta_job);
    for (int g = 0; g < job.interpolators; g++) begin
      if (!job.stopped[g] && job.snap_count[g] != job.group) begin
        job_fail(job, $sformatf(
                 "%s: interpolator %0d ended after %0d of %0d vectors without stop",
                 job_name(
                     job
                 ),
                 g,
                 job.snap_count[g],
                 job.group
                 ));
      end
    end

    cycles = job.last_snap_edge - job.start_edge;
    bound  = interp_bound(job);
    if (interp_worst_bound < 0 || cycles - bound > interp_worst - interp_worst_bound) begin
      interp_worst = cycles;
      interp_worst_bound = bound;
      interp_worst_code = code;
    end
    if (perf && cycles > bound + PIPE_SLACK) begin
      job_fail(job, $sformatf(
               "%s: last snapshot %0d cycles after the start, bound %0d + %0d",
               job_name(
                   job
               ),
               cycles,
               bound,
               PIPE_SLACK
               ));
    end

    // Pace of the walk, one interpolator at a time
    for (int g = 0; g < job.interpolators; g++) begin
      real pace;
      if (job.snap_count[g] < 2) continue;
      pace = real'(job.snap_last[g] - job.snap_first[g]) / real'(job.snap_count[g] - 1);
      if (pace - real'(walk_pace(
              job
          )) > pace_worst - real'(pace_worst_target) || pace_worst_target == 0) begin
        pace_worst = pace;
        pace_worst_target = walk_pace(job);
        pace_worst_code = code;
      end
      if (job.snap_gap_max[g] > pace_gap_worst) pace_gap_worst = job.snap_gap_max[g];
      if (perf && pace > real'(walk_pace(job))) begin
        job_fail(job, $sformatf(
                 "%s: interpolator %0d gave a snapshot every %.2f cycles, target %0d",
                 job_name(
                     job
                 ),
                 g,
                 pace,
                 walk_pace(
                     job
                 )
                 ));
      end
    end
  endfunction

  // Done pulse
  function automatic void check_done();
    interp_job job;
    job = job_of(done_job);
    if (stale(job, "done")) return;
    job.done_count++;
    if (job.done_count > 1) begin
      job_fail(job, $sformatf("%s: done pulse %0d", job_name(job), job.done_count));
      return;
    end
    job.done_edge = cycle;
    if (job.next_start_edge >= 0 && cycle > job.next_start_edge + DONE_LAG) begin
      job_fail(job, $sformatf(
               "%s: done %0d cycles after the next job started",
               job_name(
                   job
               ),
               cycle - job.next_start_edge
               ));
    end
  endfunction

  // Stop may only follow a pass that was offered by this interpolator or a lower one
  function automatic void check_stop();
    interp_job job;
    job = running_job;
    if (job == null || cycle <= job.start_edge + 2) return;
    for (int g = 0; g < P; g++) begin
      if (!stop[g] || job.stopped[g]) continue;
      job.stopped[g] = 1'b1;
      if (g >= job.interpolators) continue;
      begin
        bit found;
        found = 1'b0;
        for (int t = 0; t < (g + 1) * job.group && t < job.vectors; t++) begin
          if (job.exp_pass[t] && job.seen_valid[t]) found = 1'b1;
        end
        if (!found)
          job_fail(job, $sformatf(
                   "%s: stop of interpolator %0d with no pass offered", job_name(job), g));
      end
    end
  endfunction

  // Hold rules of the two channels
  function automatic void check_holds();
    for (int g = 0; g < P; g++) begin
      interp_job job;
      if (!snap_valid_q[g] || snap_taken_q[g]) continue;
      job = job_of(snap_q[g].job);
      if (job != null && job.aborted && cycle >= job.abort_edge) continue;

      // A stopped interpolator withdraws the snapshot it was offering
      if (!snap_valid[g] && stop_q[g]) continue;
      if (!snap_valid[g] || snap[g] != snap_q[g]) begin
        job_fail(job, $sformatf(
                 "%s: interpolator %0d dropped or changed index %0d before it was taken%s",
                 (job != null) ? job_name(
                     job
                 ) : "unknown job",
                 g,
                 snap_q[g].index,
                 stop[g] ? ", with stop" : ""
                 ));
      end
    end
    if (dec_valid_q && !dec_taken_q) begin
      interp_job job;
      job = job_of(dec_q.job);
      if (!(job != null && job.aborted && cycle >= job.abort_edge)) begin
        if (!dec_valid || dec != dec_q) begin
          job_fail(job, "decision dropped or changed before it was taken");
        end
      end
    end
  endfunction

  // One clock edge: check what the units showed, then set the inputs for the next cycle
  task automatic edge_step();
    bit snap_taken[P];
    bit dec_taken;

    // Trace the ports on request
    if (trace) begin
      string line;
      line = $sformatf(
          "[%0d] load %0d/%0d free %0d start %0d/%0d done %0d",
          cycle,
          pt_wr_valid,
          load_done,
          load_free,
          start_valid,
          start_ready,
          done_valid
      );
      for (int g = 0; g < P; g++) begin
        if (snap_valid[g]) begin
          line = {
            line,
            $sformatf(
                " snap%0d %0d.%0d idx %0d%s deg %0d",
                g,
                snap[g].job.gen,
                snap[g].job.id,
                snap[g].index,
                snap_ready[g] ? " taken" : "",
                snap[g].q1_deg
            )
          };
        end
      end
      if (stop != '0) line = {line, $sformatf(" stop %b", stop)};
      if (dec_valid) begin
        line = {
          line,
          $sformatf(
              " dec %0d.%0d pass %0d idx %0d%s",
              dec.job.gen,
              dec.job.id,
              dec.pass,
              dec.index,
              dec_ready ? " taken" : ""
          )
        };
      end
      if (abort_valid) line = {line, $sformatf(" abort %0d.%0d", abort_job.gen, abort_job.id)};
      $display("%s", line);
    end

    // Monitor
    check_holds();
    for (int g = 0; g < P; g++) begin
      snap_taken[g] = snap_valid[g] && snap_ready[g];
      if (snap_valid[g]) check_snapshot(g, snap_taken[g]);
    end
    dec_taken = dec_valid && dec_ready;
    if (dec_valid) check_decision(dec_taken);
    if (done_valid) check_done();
    check_stop();
    for (int g = 0; g < P; g++) begin
      snap_valid_q[g] = snap_valid[g];
      snap_taken_q[g] = snap_taken[g];
      stop_q[g]       = stop[g];
      snap_q[g]       = snap[g];
    end
    dec_valid_q = dec_valid;
    dec_taken_q = dec_taken;
    dec_q = dec;
    if (expect_free_by >= 0 && load_free) expect_free_by = -1;
    if (expect_free_by >= 0 && cycle > expect_free_by) begin
      fail("load buffer still busy after the abort of the ready job");
      expect_free_by = -1;
    end

    abort_now = 1'b0;
    abort_valid <= 1'b0;
    load_done   <= 1'b0;

    // Start transfer, as brc_sched drives it
    if (start_valid && start_ready) begin
      interp_job job;
      job = ready_job;
      job.start_edge = cycle;
      if (running_job != null) begin
        running_job.next_start_edge = cycle;
        if (running_job.done_edge >= 0 && running_job.load_edge >= 0 &&
            job.load_edge < running_job.done_edge && cycle > running_job.done_edge + START_GAP) begin
          job_fail(job, $sformatf(
                   "%s waited %0d cycles after the interpolators ended",
                   job_name(
                       job
                   ),
                   cycle - running_job.done_edge
                   ));
        end
        if (perf && job.load_edge < running_job.start_edge + interp_bound(running_job)) begin
          int interval;
          interval = cycle - running_job.start_edge;
          if (interval_worst_bound < 0 || interval - interp_bound(
                  running_job
              ) > interval_worst - interval_worst_bound) begin
            interval_worst = interval;
            interval_worst_bound = interp_bound(running_job);
          end
          if (interval > interp_bound(running_job) + START_GAP) begin
            job_fail(job, $sformatf(
                     "%s entered %0d cycles after the previous job, target %0d",
                     job_name(
                         job
                     ),
                     interval,
                     interp_bound(
                         running_job
                     ) + START_GAP
                     ));
          end
        end
      end
      if (expect_start_by >= 0) expect_start_by = -1;
      running_job = job;
      ready_job   = null;
      start_valid <= 1'b0;
      $display("[%0d] %s: started, %0d vectors over %0d interpolators", cycle, job_name(job),
               job.vectors, job.interpolators);
    end else if (start_valid && !start_ready && ready_job == null) begin
      start_valid <= 1'b0;
    end
    if (expect_start_by >= 0 && cycle > expect_start_by) begin
      fail("waiting job did not start at once after the abort");
      expect_start_by = -1;
    end

    // Decision ready, with random delays; jobs that wait for their abort are held
    if (perf) begin
      dec_ready <= 1'b1;
    end else if (dec_taken || !dec_valid) begin
      dec_ready <= 1'b0;
      dec_wait = -1;
    end else if (!dec_ready) begin
      interp_job job;
      job = job_of(dec.job);
      if (job != null && !job.aborted &&
          (job.abort_plan == PH_ROOTS || job.abort_plan == PH_DECISION)) begin
        dec_wait = -1;
      end else if (dec_wait < 0) begin
        dec_wait = $urandom_range(dec_delay_max, 0);
      end else if (dec_wait > 0) begin
        dec_wait--;
      end else begin
        dec_ready <= 1'b1;
        dec_wait = -1;
      end
    end

    // Aborts of a job in the interpolators or in brc_psel
    foreach (jobs[i]) begin
      interp_job job;
      job = jobs[i];
      if (job.aborted || job.start_edge < 0 || job.dec_edge >= 0) continue;
      if (abort_now) break;
      case (job.abort_plan)
        PH_FORWARD, PH_ITER: begin
          if (job == running_job && cycle >= job.start_edge + job.abort_trigger &&
              (ready_job != null || jobs_loaded == jobs_total)) begin
            send_abort(job);
          end
        end
        PH_ROOTS: begin
          if (job.done_edge >= 0 && cycle >= job.done_edge + job.abort_trigger) send_abort(job);
        end
        PH_DECISION: begin
          if (job.dec_seen_edge >= 0 && cycle >= job.dec_seen_edge + job.abort_trigger) begin
            send_abort(job);
          end
        end
        default: ;
      endcase
      if (job.aborted && job == dec_job_pending) dec_job_pending = null;
    end

    // Ready job: start it, or abort it while it waits
    if (ready_job != null && !start_valid) begin
      if (ready_job.abort_plan == PH_READY) begin
        if (start_wait > 0) start_wait--;
        else if (!abort_now) begin
          send_abort(ready_job);
          ready_job = null;
        end
      end else if (start_wait > 0) begin
        start_wait--;
      end else begin
        start_valid <= 1'b1;
        start_job   <= ready_job.info;
      end
    end

    // Load buffer, as brc_reenc writes it
    if (load_cur != null) begin
      if (load_cur.abort_plan == PH_LOAD && load_point == load_cur.abort_trigger &&
          !abort_now) begin
        pt_wr_valid <= 1'b0;
        send_abort(load_cur);
        load_cur = null;
      end else if (load_point < load_cur.npts) begin
        brc_point_t point;
        point.index = PTS_W'(load_point);
        point.pos = POS_W'(load_cur.pos[load_point]);
        point.y_hard = SYM_W'(load_cur.y_hard[load_point]);
        point.y_second = SYM_W'(load_cur.y_second[load_point]);
        pt_wr_valid <= 1'b1;
        pt_wr <= point;
        load_point++;
      end else begin
        pt_wr_valid <= 1'b0;
        load_done <= 1'b1;
        load_job <= load_cur.info.job;
        load_cur.load_edge = cycle + 1;
        ready_job = load_cur;
        start_wait = (perf || ready_job.abort_plan == PH_READY) ? ready_job.abort_trigger :
            $urandom_range(start_delay_max, 0);
        if (perf) start_wait = 0;
        load_cur = null;
      end
    end else if (ready_job == null && load_free && jobs_loaded < jobs_total &&
                 expect_free_by < 0) begin
      if (load_wait > 0) begin
        load_wait--;
      end else begin
        load_cur = jobs[jobs_loaded];
        jobs_loaded++;
        load_point = 0;
        load_wait  = perf ? 0 : $urandom_range(3, 0);
        if (load_cur.abort_plan == PH_LOAD && load_cur.abort_trigger == 0 && !abort_now) begin
          send_abort(load_cur);
          load_cur = null;
        end else begin
          brc_point_t point;
          point.index = '0;
          point.pos = POS_W'(load_cur.pos[0]);
          point.y_hard = SYM_W'(load_cur.y_hard[0]);
          point.y_second = SYM_W'(load_cur.y_second[0]);
          pt_wr_valid <= 1'b1;
          pt_wr <= point;
          load_point = 1;
        end
      end
    end
  endtask

  always @(posedge clk) begin
    if (running) edge_step();
  end

  // Parse a comma-separated list of integers, or of n:k pairs
  function automatic void parse_list(input string text, output int first[$], output int second[$]);
    int pos;
    pos = 0;
    first = {};
    second = {};
    while (pos < text.len()) begin
      int stop_at;
      int a;
      int b;
      string item;
      stop_at = pos;
      while (stop_at < text.len() && text[stop_at] != ",") stop_at++;
      item = text.substr(pos, stop_at - 1);
      if ($sscanf(item, "%d:%d", a, b) == 2) begin
        first.push_back(a);
        second.push_back(b);
      end else if ($sscanf(item, "%d", a) == 1) begin
        first.push_back(a);
      end else begin
        $display("FAIL: bad list entry %s", item);
        $finish;
      end
      pos = stop_at + 1;
    end
  endfunction

  function automatic void parse_kinds(input string text);
    int pos;
    pos = 0;
    kind_list = {};
    while (pos < text.len()) begin
      int stop_at;
      string item;
      bit known;
      stop_at = pos;
      while (stop_at < text.len() && text[stop_at] != ",") stop_at++;
      item  = text.substr(pos, stop_at - 1);
      known = 1'b0;
      for (int k = 0; k < KINDS; k++) begin
        if (item == kind_name(k)) begin
          kind_list.push_back(k);
          known = 1'b1;
        end
      end
      if (!known) begin
        $display("FAIL: unknown point set %s", item);
        $finish;
      end
      pos = stop_at + 1;
    end
  endfunction

  // Run and report
  initial begin
    string text;
    string codes_text;
    int unused[$];
    int limit;
    int budget;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("jobs=%d", jobs_total)) jobs_total = 12;
    if (!$value$plusargs("codes=%s", codes_text)) codes_text = "458:410";
    parse_list(codes_text, code_n, code_k);
    if (!$value$plusargs("eta=%s", text)) text = "10";
    parse_list(text, eta_list, unused);
    if (!$value$plusargs("rho=%s", text)) text = "0";
    parse_list(text, rho_list, unused);
    if (!$value$plusargs("kinds=%s", text)) text = "random,curve,llr";
    parse_kinds(text);
    if (!$value$plusargs("aborts=%d", abort_pct)) abort_pct = 0;
    if (!$value$plusargs("dec_delay=%d", dec_delay_max)) dec_delay_max = 8;
    if (!$value$plusargs("start_delay=%d", start_delay_max)) start_delay_max = 8;
    perf = $test$plusargs("perf");
    need_phases = $test$plusargs("all_phases");
    trace = $test$plusargs("trace");
    if (perf) dec_ready = 1'b1;
    void'($urandom(seed));
    build_field();
    foreach (phase_hits[p]) phase_hits[p] = 0;
    foreach (kind_count[k]) kind_count[k] = 0;
    $display("tb_brc_interp: P %0d, seed %0d, %0d jobs, codes %s, %s%s", P, seed, jobs_total,
             codes_text, perf ? "timing checked" : "random handshakes", (abort_pct > 0) ? $sformatf
             (", aborts on %0d%% of jobs", abort_pct) : "");

    // Build every job and its expected results ahead of the run
    budget = 0;
    for (int i = 0; i < jobs_total; i++) begin
      interp_job job;
      job = make_job(i);
      jobs.push_back(job);
      budget += 2 * interp_bound(job) + job.npts + 400 + dec_delay_max + start_delay_max;
      $display("model: %s, %s", job_name(job), (job.pass_index >= 0) ? $sformatf
               ("first pass at index %0d of %0d", job.pass_index, job.vectors) : $sformatf
               ("no pass in %0d vectors", job.vectors));
    end

    // Assert reset with an edge so that the asynchronous resets act before the first clock
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    running = 1'b1;

    limit   = cycle + budget + 2000;
    while (jobs_finished < jobs_total && cycle < limit) @(posedge clk);
    repeat (200) @(posedge clk);
    running = 1'b0;
    if (cycle >= limit)
      fail($sformatf("watchdog: %0d of %0d jobs ended", jobs_finished, jobs_total));
    foreach (jobs[i]) begin
      interp_job job;
      job = jobs[i];
      if (job.aborted) continue;
      if (job.done_count != 1 || job.dec_edge < 0) begin
        job_fail(job, $sformatf(
                 "%s: %0d done pulses, decision %s",
                 job_name(
                     job
                 ),
                 job.done_count,
                 (job.dec_edge >= 0) ? "taken" : "missing"
                 ));
      end
    end

    // Figures
    $display(
        "tb_brc_interp: %0d snapshots checked, %0d decisions (%0d passes), %0d model cross-checks",
        snaps_checked, decisions, passes, model_checks);
    for (int k = 0; k < KINDS; k++) begin
      if (kind_count[k] > 0)
        $display("tb_brc_interp: point set %s: %0d jobs", kind_name(k), kind_count[k]);
    end
    if (abort_pct > 0) begin
      $display("tb_brc_interp: %0d starts at once after an abort, %0d load buffers freed by one",
               restarts_checked, frees_checked);
    end
    if (need_phases && (restarts_checked == 0 || frees_checked == 0)) begin
      fail("no abort of a running job with the next job waiting, or of a ready job");
    end
    for (int p = 1; p < PHASES; p++) begin
      if (abort_pct > 0)
        $display("tb_brc_interp: aborts in phase %s: %0d", phase_name(p), phase_hits[p]);
      if (need_phases && phase_hits[p] == 0) fail($sformatf("no abort in phase %s", phase_name(p)));
    end
    $display("tb_brc_interp: largest partner x-degree %0d (q1 %0d) at N %0d, RAM holds x^%0d",
             partner_xdeg_max, partner_q1deg_max, partner_npts, COEF_MAX - 1);
    if (interp_worst_bound >= 0) begin
      $display(
          "tb_brc_interp: worst interpolation %0d cycles to the last snapshot, bound %0d, at %s, P %0d",
          interp_worst, interp_worst_bound, interp_worst_code, P);
    end
    if (decision_worst_bound >= 0) begin
      $display("tb_brc_interp: worst decision %0d cycles after the start, bound %0d, at %s",
               decision_worst, decision_worst_bound, decision_worst_code);
    end
    if (interval_worst_bound >= 0) begin
      $display("tb_brc_interp: worst job interval %0d cycles, target %0d", interval_worst,
               interval_worst_bound + START_GAP);
    end
    if (pace_worst_target > 0) begin
      $display(
          "tb_brc_interp: slowest walk %.2f cycles a snapshot (longest gap %0d), target %0d, at %s",
          pace_worst, pace_gap_worst, pace_worst_target, pace_worst_code);
    end
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule : tb_brc_interp
