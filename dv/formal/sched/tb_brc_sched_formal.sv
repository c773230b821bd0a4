// Scheduler property testbench

module tb_brc_sched_formal;
  import brc_pkg::*;

  localparam int SLOTS = 4;
  localparam int STREAMS_USED = 2;
  localparam int PHASE_CYCLES = 400;

  // Slot life as the driver sees it
  localparam int SLOT_FREE = 0;
  localparam int SLOT_TAKEN = 1;
  localparam int SLOT_ENDED = 2;
  localparam int SLOT_FINAL = 3;
  localparam int SLOT_RELEASED = 4;

  logic                       clk;
  logic                       rst_n;
  time_t                      now;
  logic                       slot_take;
  brc_word_desc_t             slot_desc;
  logic                       word_end;
  brc_job_tag_t               word_end_job;
  logic                       verdict_valid;
  brc_verdict_t               verdict;
  logic                       rel_ready;
  logic                       out_done;
  logic           [JOB_W-1:0] out_done_slot;

  int                         slot_state    [SLOTS];
  int                         fresh_slot;
  brc_job_tag_t               slot_job      [SLOTS];
  int                         cycles;
  int                         words;
  int                         resets;
  int                         take_pct;
  int                         ready_pct;
  int                         done_pct;
  int                         seed;
  int                         total_cycles;

  brc_sched_formal #(
      .OBUF_SLOTS(SLOTS)
  ) u_harness (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .time_i         (now),
      .slot_take_i    (slot_take),
      .slot_desc_i    (slot_desc),
      .word_end_i     (word_end),
      .word_end_job_i (word_end_job),
      .word_end_time_i(now),
      .verdict_valid_i(verdict_valid),
      .verdict_i      (verdict),
      .rel_ready_i    (rel_ready),
      .out_done_i     (out_done),
      .out_done_slot_i(out_done_slot)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Pick a random slot in a given state, or -1
  function automatic int pick_slot(input int state);
    int count;
    int choice;
    count = 0;
    for (int i = 0; i < SLOTS; i++) begin
      count += int'((slot_state[i] == state) && (i != fresh_slot));
    end
    if (count == 0) begin
      return -1;
    end
    choice = $urandom_range(count - 1);
    for (int i = 0; i < SLOTS; i++) begin
      if ((slot_state[i] == state) && (i != fresh_slot)) begin
        if (choice == 0) begin
          return i;
        end
        choice--;
      end
    end
    return -1;
  endfunction

  function automatic bit chance(input int percent);
    return $urandom_range(99) < percent;
  endfunction

  task automatic clear_slots();
    fresh_slot = -1;
    for (int i = 0; i < SLOTS; i++) begin
      slot_state[i] = SLOT_FREE;
      slot_job[i]   = '0;
    end
  endtask

  // Drive one cycle of inputs from the slot states
  task automatic drive_inputs();
    int slot;

    slot_take = 1'b0;
    slot_desc = brc_word_desc_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
    if (u_harness.slot_avail && chance(take_pct)) begin
      slot_take            = 1'b1;
      slot_desc.job        = u_harness.slot_tag;
      slot_desc.stream     = STREAM_W'($urandom_range(STREAMS_USED - 1));
      slot_desc.profile_id = PROF_W'($urandom_range(1));
      slot_desc.tag        = TAG_W'($urandom_range(3));
      slot_desc.profile.n  = N_W'($urandom_range(N_MAX, 4));
      slot_desc.profile.k  = N_W'($urandom_range(int'(slot_desc.profile.n) - 1, 2));
      slot_desc.geom       = geom_of(slot_desc.profile);
    end

    slot         = pick_slot(SLOT_TAKEN);
    word_end     = 1'b0;
    word_end_job = brc_job_tag_t'($urandom);
    if ((slot >= 0) && !u_harness.end_last_q && chance(50)) begin
      word_end     = 1'b1;
      word_end_job = slot_job[slot];
    end

    slot          = pick_slot(SLOT_ENDED);
    verdict_valid = 1'b0;
    verdict       = brc_verdict_t'({$urandom, $urandom});
    if ((slot >= 0) && chance(50)) begin
      verdict_valid = 1'b1;
      verdict.job   = slot_job[slot];
    end
    if (!verdict.ok) begin
      verdict.margin = '0;
    end

    rel_ready     = chance(ready_pct);

    slot          = pick_slot(SLOT_RELEASED);
    out_done      = 1'b0;
    out_done_slot = JOB_W'($urandom);
    if ((slot >= 0) && chance(done_pct)) begin
      out_done      = 1'b1;
      out_done_slot = JOB_W'(slot);
    end
  endtask

  // Follow the handshakes at the clock edge
  task automatic update_slots();
    now        = now + 1'b1;
    fresh_slot = -1;
    if (slot_take) begin
      fresh_slot = int'(slot_desc.job.id[1:0]);
      slot_state[slot_desc.job.id[1:0]] = SLOT_TAKEN;
      slot_job[slot_desc.job.id[1:0]] = slot_desc.job;
    end
    if (word_end) begin
      slot_state[word_end_job.id[1:0]] = SLOT_ENDED;
    end
    if (verdict_valid) begin
      slot_state[verdict.job.id[1:0]] = SLOT_FINAL;
    end
    if (u_harness.rel_valid && rel_ready) begin
      slot_state[u_harness.rel.slot[1:0]] = SLOT_RELEASED;
      words++;
    end
    if (out_done) begin
      slot_state[out_done_slot[1:0]] = SLOT_FREE;
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("cycles=%d", total_cycles)) begin
      total_cycles = 20000;
    end
    void'($urandom(seed));
    $display("tb_brc_sched_formal: seed %0d, %0d cycles", seed, total_cycles);

    rst_n         = 1'b0;
    now           = '0;
    slot_take     = 1'b0;
    slot_desc     = '0;
    word_end      = 1'b0;
    word_end_job  = '0;
    verdict_valid = 1'b0;
    verdict       = '0;
    rel_ready     = 1'b0;
    out_done      = 1'b0;
    out_done_slot = '0;
    words         = 0;
    resets        = 0;
    take_pct      = 60;
    ready_pct     = 100;
    done_pct      = 50;
    clear_slots();

    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (cycles = 0; cycles < total_cycles; cycles++) begin
      // Change the traffic mix every phase
      if ((cycles % PHASE_CYCLES) == 0) begin
        take_pct  = $urandom_range(20, 100);
        ready_pct = chance(50) ? 100 : $urandom_range(10, 100);
        done_pct  = $urandom_range(10, 100);
        $display("cycle %0d: %0d words released, take %0d%%, ready %0d%%, done %0d%%", cycles,
                 words, take_pct, ready_pct, done_pct);
      end

      // Reset now and then in mid-traffic
      if ((cycles % (PHASE_CYCLES * 3)) == (PHASE_CYCLES * 3 - 7)) begin
        @(negedge clk);
        rst_n         = 1'b0;
        slot_take     = 1'b0;
        word_end      = 1'b0;
        verdict_valid = 1'b0;
        out_done      = 1'b0;
        clear_slots();
        resets++;
        @(negedge clk);
        rst_n = 1'b1;
      end

      @(negedge clk);
      drive_inputs();
      @(posedge clk);
      update_slots();
    end

    if (words < total_cycles / 20) begin
      $error("only %0d words released in %0d cycles", words, total_cycles);
    end
    $display("PASS tb_brc_sched_formal: %0d words released, %0d resets", words, resets);
    $finish;
  end

endmodule : tb_brc_sched_formal
