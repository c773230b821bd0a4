// Chase agreement scenarios

localparam int CHASE_DEADLINE = 60000;
localparam int CHASE_WINDOW_MAX = 4;
localparam int CHASE_POLL = 64;
localparam int CHASE_STALL_LIMIT = 40000;
localparam int CHASE_TRIES = 20000;

// Code, channel and selection of one agreement profile
typedef struct {
  int n;
  int k;
  int eta;
  int thresh;
  int awgn_snr;
  int burst_snr;
  int burst_param;
  int burst_percent;
  bit odd_only;
} chase_setting_t;

// Settings put most failing words within the soft decoder's reach, and some beyond it
function automatic bit chase_setting_of(string name, output chase_setting_t setting);
  case (name)
    "long":  setting = '{458, 410, 10, 0, 590, 640, 200, 50, 1'b0};
    "short": setting = '{255, 223, 8, 2, 575, 610, 200, 50, 1'b0};
    "odd":   setting = '{204, 172, 8, 3, 650, 690, 200, 50, 1'b1};
    default: return 1'b0;
  endcase
  return 1'b1;
endfunction

// Channel word of profile 0 that fails the hard verdict and can be admitted. With odd_only it
// also has erasures and an odd N = n - k - rho.
function automatic brc_word chase_word(chase_setting_t setting, output int kind);
  brc_word w;
  bit taken;
  int tries;
  tries = 0;
  do begin
    w = stim.new_word(rng.range(0, STREAMS - 1), 0);
    kind = rng.chance(setting.burst_percent) ? MODEL_CHANNEL_BURST : MODEL_CHANNEL_AWGN;
    if (kind == MODEL_CHANNEL_AWGN) stim.channel(w, kind, setting.awgn_snr, 0);
    else stim.channel(w, kind, setting.burst_snr, setting.burst_param);
    stim.predict(w);
    taken = w.soft_possible;
    if (setting.odd_only) taken = taken && w.exp_rho > 0 && (w.n - w.k - w.exp_rho) % 2 == 1;
    tries++;
  end while (!taken && tries < CHASE_TRIES);
  if (!taken) sb.fail("testbench: the channel gave no failing word of the chase profile");
  w.soft_need = SOFT_RESULT;
  return w;
endfunction

// One word's LLRs, result and decision, in the format of the brute-force check
function automatic void chase_write(int file, brc_word w, brc_record_t record, int kind);
  string line;
  w.soft_model();
  $fdisplay(
      file,
      "word %0d n %0d k %0d eta %0d thresh %0d outcome %0d reason %0d soft %0d tv %0d seed %0d kind %0d rho %0d model_rc %0d model_tv %0d",
      w.id, w.n, w.k, w.prof.eta, w.prof.thresh, w.out.side.outcome, w.out.side.reason,
      w.out.side.path.soft_dec, record.tv_index, seed, kind, w.exp_rho, w.soft_rc, w.soft_tv);
  line = "llr";
  for (int j = 0; j < 10 * w.n; j++) line = {line, $sformatf(" %0d", w.llr[j])};
  $fdisplay(file, "%s", line);
  line = "result";
  for (int j = 0; j < w.n; j++) begin
    int index;
    index = w.n - 1 - j;
    line  = {line, $sformatf(" %0d", (index < w.out.sym.size()) ? w.out.sym[index] : -1)};
  end
  $fdisplay(file, "%s", line);
endfunction

// Pop every held record, match it to its word and write the word out
task automatic chase_records(ref brc_word waiting[$], ref int kinds[int], input int file,
                             ref int written);
  int status;
  int found;
  brc_record_t record;
  brc_word w;

  apb.read(REG_REC_STATUS, status);
  if (((status >> 16) & 'hFFFF) != 0)
    sb.fail($sformatf("chase: %0d records dropped", (status >> 16) & 'hFFFF));
  repeat (status & 'hFF) begin
    read_record(record);
    apb.write(REG_REC_POP, 1);
    found = -1;
    foreach (waiting[i])
    if (found < 0 && waiting[i].stream == int'(record.stream) && waiting[i].tag == int'(record.tag))
      found = i;
    if (found < 0) begin
      sb.fail($sformatf(
              "chase: record of stream %0d tag 0x%04h matches no word", record.stream, record.tag));
      continue;
    end
    w = waiting[found];
    waiting.delete(found);
    if (w.out == null) begin
      sb.fail($sformatf("%s: record before the word left the output", w.describe()));
      continue;
    end
    check_record(record, w);
    chase_write(file, w, record, kinds[w.id]);
    written++;
  end
endtask

// Failing channel words of one profile, with at most a window of them in the block so that every
// one is admitted. Their LLRs and results go to a file for the brute-force check.
task automatic test_chase_scale();
  chase_setting_t setting;
  string name;
  string path;
  string selection;
  int file;
  int words;
  int window;
  int sent;
  int written;
  int kind;
  int kinds[int];
  int reported;
  int last_written;
  longint idle_since;
  longint start;
  brc_word w;
  brc_word waiting[$];

  if (!$value$plusargs("chase_profile=%s", name)) name = "long";
  if (!$value$plusargs("chase_words=%d", words)) words = 20;
  if (!$value$plusargs("chase_window=%d", window)) window = CHASE_WINDOW_MAX;
  if (!$value$plusargs("chase_out=%s", path)) path = "chase_words.txt";
  if (!chase_setting_of(name, setting)) begin
    sb.fail($sformatf("chase: no profile named %s", name));
    return;
  end
  if (window < 1 || window > CHASE_WINDOW_MAX) begin
    sb.fail($sformatf("chase: window %0d outside 1 to %0d", window, CHASE_WINDOW_MAX));
    return;
  end
  file = $fopen(path, "w");
  if (file == 0) begin
    sb.fail($sformatf("chase: cannot open %s", path));
    return;
  end
  max_cycles = 200000 + 12000 * longint'(words);

  soft_profile(0, setting.n, setting.k, setting.eta, CHASE_DEADLINE, soft_guard_min(setting.n),
               soft_budget_min(setting.n, setting.k, setting.eta), 1, setting.thresh);
  det.gap_percent = 0;
  out.set_mode(READY_ALWAYS);
  $fdisplay(
      file,
      "profile %s seed %0d n %0d k %0d eta %0d thresh %0d awgn_snr %0d burst_snr %0d burst_param %0d burst_percent %0d window %0d",
      name, seed, setting.n, setting.k, setting.eta, setting.thresh, setting.awgn_snr,
      setting.burst_snr, setting.burst_param, setting.burst_percent, window);
  selection = "";
  if (setting.odd_only) selection = ", odd N with erasures only";
  $display(
      "[%0d] chase %s seed %0d: %0d failing words of (%0d,%0d), eta %0d, threshold %0d, AWGN at %0d.%02d dB, burst channel on %0d%% of words at %0d.%02d dB with %0d.%02d bursts a word, window %0d%s",
      tb_cycle, name, seed, words, setting.n, setting.k, setting.eta, setting.thresh,
      setting.awgn_snr / 100, setting.awgn_snr % 100, setting.burst_percent,
      setting.burst_snr / 100, setting.burst_snr % 100, setting.burst_param / 100,
      setting.burst_param % 100, window, selection);

  // Flush progress lines, which a parallel run reads through a pipe
  $fflush();

  // Keep up to a window of words in the block, topping it up as results leave
  sent = 0;
  written = 0;
  reported = 0;
  start = tb_cycle;
  idle_since = tb_cycle;
  while (sent < words || waiting.size() > 0) begin
    if (sent < words && sb.outstanding() < window) begin
      w = chase_word(setting, kind);
      kinds[w.id] = kind;
      det.send(w);
      waiting.push_back(w);
      sent++;
      continue;
    end
    wait_cycles(CHASE_POLL);
    last_written = written;
    chase_records(waiting, kinds, file, written);
    if (written != last_written) idle_since = tb_cycle;
    if (written >= reported + 10 || (written == words && reported < words)) begin
      reported = written;
      $display("[%0d] chase %s seed %0d: %0d of %0d words decoded, %s", tb_cycle, name, seed,
               written, words, sb.soft_summary());
      $fflush();
    end
    if (tb_cycle - idle_since > CHASE_STALL_LIMIT) begin
      sb.fail(
          $sformatf(
          "chase: no record for %0d cycles, %0d words waiting", CHASE_STALL_LIMIT, waiting.size()));
      sb.report_pending();
      break;
    end
  end
  $fdisplay(file, "end %0d", written);
  $fclose(file);

  if (written != words) sb.fail($sformatf("chase: %0d of %0d words written", written, words));
  if (sb.soft_not_admitted != 0 || sb.soft_expired != 0)
    sb.fail($sformatf(
            "chase: %0d words not admitted and %0d expired, every word must get its soft result",
            sb.soft_not_admitted,
            sb.soft_expired
            ));
  $display("[%0d] chase %s seed %0d: %0d words written to %s in %0d cycles, %s", tb_cycle, name,
           seed, written, path, tb_cycle - start, sb.soft_summary());
endtask
