// Release offer scenarios

localparam int OFFER_JOB_STREAM = 3;
localparam int OFFER_OTHER_STREAM = 5;
localparam int OFFER_HELD_WORDS = 6;

// Every pair of the sweep, with +offer_grid
localparam int OFFER_DELTA_FIRST = 14;
localparam int OFFER_DELTA_LAST = 18;
localparam int OFFER_INDEX_FIRST = 108;
localparam int OFFER_INDEX_LAST = 124;

int offer_lowest_slack;
string offer_lowest_where;

function automatic int offer_slack(brc_word w);
  return w.prof.deadline - w.latency;
endfunction

function automatic void offer_note_slack(brc_word w, int delta, int index);
  if (offer_slack(w) >= offer_lowest_slack) return;
  offer_lowest_slack = offer_slack(w);
  offer_lowest_where = $sformatf("%s, delta %0d index %0d", w.describe(), delta, index);
endfunction

// Job j of stream 3 takes engine 0, with its stream's urgency at the expiry sweep's tight offset
// base - 240 + delta, so that j's commit ends close to its expiry. Job o of stream 5 follows at
// once on engine 1 and passes at the given test vector, which ends it a little before j, and six
// passing words of stream 5 wait behind it. Stream 5 is served after stream 3, so once j's word
// is final only the stream 5 word already on the port may go ahead of it and its follower. With
// one engine o waits behind j instead.
task automatic offer_run(int delta, int index, int base, int front, output bit cut_in);
  brc_word job;
  brc_word other;
  brc_word follower;
  brc_word sent[$];
  brc_word stream_words[$];
  int guard;
  int offset;
  int join_at;
  int deadline;
  int ahead;
  int after;
  int lowest;
  int apart;
  string side;

  cut_in = 0;
  guard = soft_guard_min(458);
  offset = base - 240 + delta;
  join_at = front + 200;

  // Follower's deadline puts stream 3's guarded urgency at the offset
  deadline = offset - join_at - ceil_div(458, 4) + 2 * ceil_div(410, 4) + guard;
  soft_profile(1, 458, 410, 10, deadline, guard, soft_budget_min(458, 410, 10));

  // Build both jobs, the held words and the follower
  job = soft_word_at(OFFER_JOB_STREAM, 0, 1023);
  job.soft_need = SOFT_ANY;
  other = soft_word_at(OFFER_OTHER_STREAM, 0, index);
  other.soft_need = SOFT_RESULT;
  sent.push_back(job);
  sent.push_back(other);
  stream_words.push_back(other);
  for (int i = 0; i < OFFER_HELD_WORDS; i++) begin
    stream_words.push_back(passing_word(OFFER_OTHER_STREAM, 0));
    sent.push_back(stream_words[i+1]);
  end
  follower = make_word(OFFER_JOB_STREAM, 1, rng.range(0, 20), 0);

  // Send them back to back, then the follower
  $display("[%0d] offer_give_way: delta %0d, stream 5 job at index %0d, follower DEADLINE %0d",
           tb_cycle, delta, index, deadline);
  send_all(sent);
  send_at(follower, job.t_last_in + join_at);
  drain_quiet(30000);
  if (job.out == null || follower.out == null) return;

  // Place the job among the words of stream 5
  ahead = 0;
  after = 0;
  foreach (stream_words[i]) begin
    if (stream_words[i].out == null) continue;
    if (stream_words[i].out.t_first < job.out.t_first) ahead++;
    else if (stream_words[i].out.t_first > follower.t_last_out) after++;
  end
  cut_in = ahead > 0 && after > 0;
  apart  = (other.out == null) ? 0 : int'(job.out.t_first - other.out.t_first);
  side   = (apart < 0) ? "after" : "before";
  if (apart < 0) apart = -apart;

  // Note the smallest slack of the run
  lowest = offer_slack(follower);
  offer_note_slack(follower, delta, index);
  foreach (sent[i]) begin
    if (sent[i].out == null) continue;
    if (offer_slack(sent[i]) < lowest) lowest = offer_slack(sent[i]);
    offer_note_slack(sent[i], delta, index);
  end
  $display(
      "offer_give_way: delta %0d index %0d: job %s %s latency %0d; stream 5 job out %0d cycles %s it, %0d stream 5 words ahead of it and %0d after the follower; slack of the job %0d, of the follower %0d, lowest %0d",
      delta, index, job.exp_outcome.name(), job.exp_reason.name(), job.latency, apart, side, ahead,
      after, offer_slack(job), offer_slack(follower), lowest);
endtask

task automatic test_offer_give_way();
  brc_word calibration;
  int deltas[$];
  int indices[$];
  int base;
  int front;
  int cut_ins;
  bit cut_in;

  max_cycles = 2000000;
  front = soft_t_prep(458, 410, 10) + brc_model_out_latency(458, 410, 0);
  soft_profile(0, 458, 410, 10, 30000, soft_guard_min(458), soft_budget_min(458, 410, 10));
  det.gap_percent = 0;
  out.set_mode(READY_ALWAYS);
  sb.check_deadline = 1;
  offer_lowest_slack = 32'h7FFF_FFFF;
  offer_lowest_where = "none";

  // Measure the job's own latency once
  calibration = soft_word_at(0, 0, 1023);
  send_one_by_one('{calibration});
  base = calibration.latency;
  $display("[%0d] offer_give_way: calibration latency %0d, %0d soft engines", tb_cycle, base,
           SOFT_ENGINES);

  // Choose the pairs of delta and test vector
  if ($test$plusargs("offer_grid")) begin
    for (int delta = OFFER_DELTA_FIRST; delta <= OFFER_DELTA_LAST; delta++)
    for (int index = OFFER_INDEX_FIRST; index <= OFFER_INDEX_LAST; index++) begin
      deltas.push_back(delta);
      indices.push_back(index);
    end
  end else if (SOFT_ENGINES > 1) begin
    deltas  = '{14, 16, 18, 14, 18, 16, 15, 17, 18};
    indices = '{112, 112, 112, 115, 115, 108, 118, 123, 124};
  end else begin
    // With one engine the stream 5 job runs after the job whatever its index
    deltas  = '{14, 16, 18};
    indices = '{112, 115, 124};
  end

  cut_ins = 0;
  foreach (deltas[i]) begin
    offer_run(deltas[i], indices[i], base, front, cut_in);
    if (cut_in) cut_ins++;
  end
  $display(
      "offer_give_way: smallest slack %0d (%s); the job went out inside stream 5's backlog in %0d of %0d runs",
      offer_lowest_slack, offer_lowest_where, cut_ins, deltas.size());
  if (SOFT_ENGINES > 1 && cut_ins == 0)
    sb.fail("offer_give_way: testbench: the job never went out inside stream 5's backlog");
endtask

`BRC_TB_TEST("offer_give_way", test_offer_give_way())
