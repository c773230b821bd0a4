// Encoder testbench classes

package brc_tb_enc_pkg;
  import brc_pkg::*;
  import brc_model_pkg::*;
  import brc_tb_pkg::*;

  typedef enum int {
    MSG_NORMAL,
    MSG_SHORT,
    MSG_LONG
  } brc_msg_kind_e;

  // Active profiles as the encoder must see them from a cycle on
  class brc_enc_set;
    longint from_cycle;
    brc_tb_profile_t prof[PROFILES];

    function new(longint from_cycle, brc_tb_profile_t prof[PROFILES]);
      this.from_cycle = from_cycle;
      this.prof = prof;
    endfunction
  endclass

  // One message as beats on s_enc, and the codeword it must give
  class brc_enc_msg;
    int id;
    int profile;
    brc_msg_kind_e kind;
    logic [ENC_W-1:0] data[$];
    bit last[$];

    // Snapshot of the profile at the first beat, and the expected codeword
    bit resolved;
    bit enable;
    int n;
    int k;
    int set_index;
    int cw[512];

    // Port timing and what came out
    longint t_first_in;
    longint t_last_in;
    longint t_first_out;
    longint t_last_out;
    int in_stalls;
    int out_beats;
    int out_sym[$];
    int errors;

    function new(int id, int profile, brc_msg_kind_e kind);
      this.id = id;
      this.profile = profile;
      this.kind = kind;
      resolved = 0;
      enable = 0;
      n = 0;
      k = 0;
      set_index = -1;
      t_first_in = -1;
      t_last_in = -1;
      t_first_out = -1;
      t_last_out = -1;
      in_stalls = 0;
      out_beats = 0;
      errors = 0;
      foreach (cw[i]) cw[i] = 0;
    endfunction

    function string describe();
      return $sformatf(
          "enc message %0d profile %0d (%0d,%0d) %s, %0d beats in",
          id,
          profile,
          n,
          k,
          kind.name(),
          data.size()
      );
    endfunction
  endclass

  // Expected codewords in message order, checked beat by beat at m_enc
  class brc_enc_checker;
    brc_scoreboard sb;
    brc_enc_set sets[$];
    brc_enc_msg pending[$];
    brc_enc_msg done[$];
    brc_enc_msg dropped_msgs[$];
    int checked;
    int dropped;
    int max_report;
    int stray;
    longint out_beats;
    longint out_stalls;

    // Hold check of the output stream
    bit held;
    logic [ENC_W-1:0] held_data;
    logic [LANES-1:0] held_user;
    logic held_last;

    // APPLY written and not yet taken, and whether the encoder input is between messages
    bit apply_pending;
    longint apply_write;
    brc_enc_set apply_set;
    longint apply_effect;
    bit in_between;

    function new(brc_scoreboard sb);
      this.sb = sb;
      checked = 0;
      dropped = 0;
      max_report = 8;
      stray = 0;
      out_beats = 0;
      out_stalls = 0;
      held = 0;
      apply_pending = 0;
      apply_write = -1;
      apply_effect = -1;
      apply_set = null;
      in_between = 1;
    endfunction

    function void note_set(longint from_cycle, brc_tb_profile_t prof[PROFILES]);
      brc_enc_set set;
      set = new(from_cycle, prof);
      sets.push_back(set);
    endfunction

    // APPLY written with its access phase ending at the given edge; the decoder input is
    // idle, so it takes effect in the first later cycle that starts between messages
    function void apply_written(longint write_edge, brc_tb_profile_t prof[PROFILES]);
      apply_pending = 1;
      apply_write = write_edge;
      apply_set = new(-1, prof);
      apply_effect = -1;
    endfunction

    // Reset: everything in flight is lost
    function int flush(longint cycle, brc_tb_profile_t prof[PROFILES]);
      int lost;
      lost = pending.size();
      pending.delete();
      sets.delete();
      note_set(cycle, prof);
      held = 0;
      apply_pending = 0;
      in_between = 1;
      return lost;
    endfunction

    // Snapshot of the message's profile, then its codeword from the model
    function void resolve(brc_enc_msg m);
      int symbols[$];
      int msg[512];
      int syn[48];
      int rc;
      if (m.resolved) return;
      m.set_index = 0;
      foreach (sets[i]) if (sets[i].from_cycle <= m.t_first_in) m.set_index = i;
      m.enable = sets[m.set_index].prof[m.profile].enable;
      m.n = sets[m.set_index].prof[m.profile].n;
      m.k = sets[m.set_index].prof[m.profile].k;
      m.resolved = 1;
      if (!m.enable) return;

      // Take four symbols a beat up to tlast, cut at k, then pad with zeros
      for (int b = 0; b < m.data.size(); b++) begin
        for (int lane = 0; lane < LANES; lane++)
        if (symbols.size() < m.k) symbols.push_back(int'(m.data[b][SYM_W*lane+:SYM_W]));
        if (m.last[b]) break;
      end
      while (symbols.size() < m.k) symbols.push_back(0);
      foreach (msg[i]) msg[i] = 0;
      for (int s = 0; s < m.k; s++) msg[m.k-1-s] = symbols[s];
      rc = brc_model_encode(m.n, m.k, msg, m.cw);
      if (rc != 0) sb.fail($sformatf("%s: model refused to encode", m.describe()));
      else if (brc_model_syndromes(m.n, m.k, m.cw, syn) != 1)
        sb.fail($sformatf("%s: model codeword has nonzero syndromes", m.describe()));
    endfunction

    // Messages of disabled profiles leave nothing at the output
    function void skip_dropped();
      while (pending.size() > 0) begin
        resolve(pending[0]);
        if (pending[0].enable) break;
        dropped++;
        dropped_msgs.push_back(pending[0]);
        void'(pending.pop_front());
      end
    endfunction

    function void accepted(brc_enc_msg m);
      pending.push_back(m);
    endfunction

    function void report(brc_enc_msg m, string text);
      m.errors++;
      if (m.errors <= max_report) sb.fail($sformatf("%s: %s", m.describe(), text));
    endfunction

    // Input side, every cycle: an APPLY takes effect in a cycle that starts between messages
    function void sample_input(bit accepted_beat, bit last, longint cycle);
      if (apply_pending && cycle >= apply_write + 1 && in_between) begin
        apply_pending = 0;
        apply_effect = cycle;
        apply_set.from_cycle = cycle + 1;
        sets.push_back(apply_set);
      end
      if (accepted_beat) in_between = last;
    endfunction

    // Output side, every cycle out of reset
    function void sample_output(bit tvalid, bit tready, logic [ENC_W-1:0] tdata,
                                logic [LANES-1:0] tuser, bit tlast, longint cycle);
      if (held && !(tvalid && tdata == held_data && tuser == held_user && tlast == held_last))
        sb.fail($sformatf(
                "m_enc: beat changed before it was taken (tvalid %0d, tdata 0x%010h was 0x%010h, tuser %b was %b, tlast %0d was %0d)",
                tvalid,
                tdata,
                held_data,
                tuser,
                held_user,
                tlast,
                held_last
                ));
      held = tvalid && !tready;
      held_data = tdata;
      held_user = tuser;
      held_last = tlast;
      if (!tvalid) return;
      skip_dropped();
      if (pending.size() == 0) begin
        stray++;
        if (stray <= max_report)
          sb.fail($sformatf(
                  "m_enc: tvalid with no message pending (tdata 0x%010h tuser %b tlast %0d)",
                  tdata,
                  tuser,
                  tlast
                  ));
        held = 0;
        return;
      end
      if (!tready) begin
        out_stalls++;
        return;
      end
      beat(tdata, tuser, tlast, cycle);
    endfunction

    function void beat(logic [ENC_W-1:0] tdata, logic [LANES-1:0] tuser, bit tlast, longint cycle);
      brc_enc_msg m;
      int b;
      int total;
      int pos;
      bit valid;
      int expected;
      int seen;
      m = pending[0];
      b = m.out_beats;
      total = ceil4(m.n);
      if (b == 0) m.t_first_out = cycle;
      out_beats++;
      for (int lane = 0; lane < LANES; lane++) begin
        pos = m.n - 1 - (LANES * b + lane);
        valid = pos >= 0 && b < total;
        expected = valid ? m.cw[pos] : 0;
        seen = int'(tdata[SYM_W*lane+:SYM_W]);
        if (tuser[lane] != valid)
          report(m, $sformatf(
                 "beat %0d lane %0d valid flag %0d, expected %0d", b, lane, tuser[lane], valid));
        if (seen != expected) begin
          if (valid)
            report(m, $sformatf(
                   "beat %0d lane %0d (position %0d) symbol 0x%03h, expected 0x%03h",
                   b,
                   lane,
                   pos,
                   seen,
                   expected
                   ));
          else report(m, $sformatf("beat %0d unused lane %0d carries 0x%03h", b, lane, seen));
        end
        if (valid) m.out_sym.push_back(seen);
      end
      m.out_beats++;
      if (tlast != (b == total - 1))
        report(m, $sformatf("tlast %0d on beat %0d of %0d", tlast, b, total));
      if (!tlast) return;

      // Codeword complete
      m.t_last_out = cycle;
      if (m.errors > max_report)
        sb.fail($sformatf("%s: %0d mismatches in all", m.describe(), m.errors));
      checked++;
      sb.compared++;
      void'(pending.pop_front());
      done.push_back(m);
    endfunction

    // Messages still waiting must all be of disabled profiles
    function void final_check();
      skip_dropped();
      foreach (pending[i]) begin
        resolve(pending[i]);
        if (pending[i].enable)
          sb.fail($sformatf(
                  "%s: no codeword (%0d beats out)", pending[i].describe(), pending[i].out_beats));
      end
      if (held) sb.fail("m_enc: a beat is still held at the end");
    endfunction
  endclass

endpackage : brc_tb_enc_pkg
