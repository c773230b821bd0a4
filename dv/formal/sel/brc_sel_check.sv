// Selector record checker

// Immediate form for the proof tools, concurrent form for the simulators
`ifdef FORMAL
`define SEL_CHECK(name, prop) \
  always_comb begin \
    if (rst_ni) begin \
      name : assert (prop); \
    end \
  end
`else
`define SEL_CHECK(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: %s", `"name`");
`endif

module brc_sel_check
  import brc_pkg::*;
  import brc_soft_pkg::*;
#(
    parameter int ROWS_LIMIT  = ROWS_MAX,
    parameter int RECORD_ROWS = PAR_MAX,
    parameter int LATENCY     = 15,
    parameter bit CHECK_DATA  = 1'b1,
    parameter int RD_PORTS    = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Word to follow, and the end of a finished one
    input logic track_i,
    input logic release_i,

    // Selector ports
    input logic                        verdict_valid_i,
    input brc_verdict_t                verdict_i,
    input logic                        p2_valid_i,
    input brc_p2_beat_t                p2_i,
    input logic                        admit_valid_i,
    input brc_admit_t                  admit_i,
    input logic                        abort_valid_i,
    input brc_job_tag_t                abort_job_i,
    input logic                        rec_done_valid_i,
    input brc_job_tag_t                rec_done_job_i,
    input logic         [RD_PORTS-1:0] rec_rd_valid_i,
    input brc_rec_rd_t  [RD_PORTS-1:0] rec_rd_i,
    input brc_rec_row_t [RD_PORTS-1:0] rec_rd_data_i,

    output logic                        following_o,
    output brc_job_tag_t                following_job_o,
    output logic         [RD_PORTS-1:0] checks_o
);

  localparam int SYMBOLS = ROWS_LIMIT * LANES;
  localparam int COUNT_W = $clog2(SYMBOLS + 1);
  localparam int AGE_W = $clog2(LATENCY + 2);

  // Low terms of the field polynomial x^10 + x^3 + 1
  localparam sym_t POLY_LOW = sym_t'(10'h009);

  typedef enum logic [1:0] {
    TRACK_IDLE,
    TRACK_ROWS,
    TRACK_WAIT,
    TRACK_DONE
  } track_e;

  // Received symbol, by arrival (row * 4 + lane)
  typedef struct packed {
    sym_t                 hard;
    logic [LLR_MAG_W-1:0] reliability;
    logic [BIT_IDX_W-1:0] weak_bit;
    logic                 erased;
  } symbol_t;

  function automatic sym_t times_alpha(input sym_t x);
    return {x[SYM_W-2:0], 1'b0} ^ (x[SYM_W-1] ? POLY_LOW : '0);
  endfunction

  function automatic sym_t times_alpha_pow(input sym_t x, input int e);
    sym_t y;
    y = x;
    for (int i = 0; i < e; i++) begin
      y = times_alpha(y);
    end
    return y;
  endfunction

  // Selection order: erased first, then reliability, then position, so a later arrival on a tie
  function automatic logic ahead(input symbol_t a, input int arrival_a, input symbol_t b,
                                 input int arrival_b);
    if (a.erased != b.erased) begin
      return a.erased;
    end
    if (a.reliability != b.reliability) begin
      return a.reliability < b.reliability;
    end
    return arrival_a > arrival_b;
  endfunction

  // Followed word
  track_e                   state_q;
  track_e                   state_d;
  brc_job_tag_t             job_q;
  logic                     decided_q;
  logic                     admitted_q;
  logic                     aborted_q;
  rec_idx_t                 entry_q;
  logic         [  N_W-1:0] n_q;
  logic         [PAR_W-1:0] parity_q;
  logic         [ETA_W-1:0] eta_q;
  logic         [  ROW_W:0] rows_q;
  logic         [AGE_W-1:0] age_q;

  logic                     cand;
  logic                     start;
  logic                     finish;
  logic                     row_in;
  logic                     reassign;
  logic                     decide;

  assign cand = verdict_valid_i && !verdict_i.ok && (verdict_i.reason == REASON_NONE);
  assign row_in = (state_q == TRACK_ROWS) && p2_valid_i && (p2_i.job == job_q);
  assign decide = (state_q != TRACK_IDLE) && !decided_q && admit_valid_i
      && (admit_i.info.job == job_q);
  assign reassign = admit_valid_i && admit_i.admitted && (admit_i.info.rec == entry_q)
      && (admit_i.info.job != job_q);

  // End a followed word once its record is given up or its entry moves on
  always_comb begin
    finish = 1'b0;
    if ((state_q == TRACK_DONE) && (release_i || reassign)) begin
      finish = 1'b1;
    end
    if ((state_q == TRACK_WAIT) && decided_q && (!admitted_q || aborted_q)
        && (int'(age_q) > LATENCY)) begin
      finish = 1'b1;
    end
  end

  assign start = cand && track_i && ((state_q == TRACK_IDLE) || finish);

  always_comb begin
    state_d = state_q;
    if (finish) begin
      state_d = TRACK_IDLE;
    end
    if (row_in && p2_i.eop) begin
      state_d = TRACK_WAIT;
    end
    if ((state_q == TRACK_WAIT) && rec_done_valid_i && (rec_done_job_i == job_q)) begin
      state_d = TRACK_DONE;
    end
    if (start) begin
      state_d = TRACK_ROWS;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= TRACK_IDLE;
      job_q      <= '0;
      decided_q  <= 1'b0;
      admitted_q <= 1'b0;
      aborted_q  <= 1'b0;
      entry_q    <= '0;
      n_q        <= '0;
      parity_q   <= '0;
      eta_q      <= '0;
      rows_q     <= '0;
      age_q      <= '0;
    end else begin
      state_q <= state_d;
      if (start) begin
        job_q      <= verdict_i.job;
        decided_q  <= 1'b0;
        admitted_q <= 1'b0;
        aborted_q  <= 1'b0;
      end else begin
        if (decide) begin
          decided_q  <= 1'b1;
          admitted_q <= admit_i.admitted;
          entry_q    <= admit_i.info.rec;
          n_q        <= admit_i.info.n;
          parity_q   <= admit_i.info.parity;
          eta_q      <= admit_i.info.eta_job;
        end
        if ((state_q != TRACK_IDLE) && abort_valid_i && (abort_job_i == job_q)) begin
          aborted_q <= 1'b1;
        end
      end
      if (row_in) begin
        rows_q <= (ROW_W + 1)'(p2_i.row) + 1'b1;
      end
      if (row_in && p2_i.eop) begin
        age_q <= '0;
      end else if ((state_q == TRACK_WAIT) && (int'(age_q) <= LATENCY)) begin
        age_q <= age_q + 1'b1;
      end
    end
  end

  assign following_o     = state_q != TRACK_IDLE;
  assign following_job_o = job_q;

  // Reads of the followed record, checked when the data returns
  if (CHECK_DATA) begin : g_data
    symbol_t [    SYMBOLS-1:0] symbol_q;
    sym_t    [RECORD_ROWS-1:0] syn_q;

    // Capture the row metrics, and the syndromes lane by lane in arrival order
    always_ff @(posedge clk_i) begin
      if (row_in) begin
        for (int l = 0; l < LANES; l++) begin
          symbol_q[int'(p2_i.row)*LANES+l].hard        <= p2_i.metric[l].hard;
          symbol_q[int'(p2_i.row)*LANES+l].reliability <= p2_i.metric[l].reliability;
          symbol_q[int'(p2_i.row)*LANES+l].weak_bit    <= p2_i.metric[l].weak_bit;
          symbol_q[int'(p2_i.row)*LANES+l].erased      <= p2_i.metric[l].erased;
        end
        for (int j = 1; j <= RECORD_ROWS; j++) begin
          sym_t s;
          s = p2_i.sop ? '0 : syn_q[j-1];
          for (int l = 0; l < LANES; l++) begin
            s = times_alpha_pow(s, j) ^ p2_i.metric[l].hard;
          end
          syn_q[j-1] <= s;
        end
      end
    end

    logic [RD_PORTS-1:0]                check_q;
    logic [RD_PORTS-1:0][REC_ROW_W-1:0] check_row_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        check_q     <= '0;
        check_row_q <= '0;
      end else begin
        for (int port = 0; port < RD_PORTS; port++) begin
          check_q[port] <= rec_rd_valid_i[port] && (state_q == TRACK_DONE)
              && (rec_rd_i[port].entry == entry_q);
          check_row_q[port] <= rec_rd_i[port].row;
        end
      end
    end

    // Erased count and the first symbol of the word
    logic [COUNT_W-1:0] rho;
    int                 first;
    int                 total;

    assign total = int'(rows_q) * LANES;
    assign first = total - int'(n_q);

    always_comb begin
      rho = '0;
      for (int a = 0; a < SYMBOLS; a++) begin
        if ((a >= first) && (a < total) && symbol_q[a].erased) begin
          rho = rho + 1'b1;
        end
      end
    end

    for (genvar port = 0; port < RD_PORTS; port++) begin : g_port
      brc_rec_row_t               data;
      int                         row;
      int                         arrival;
      logic                       in_word;
      symbol_t                    symbol;
      logic         [COUNT_W-1:0] index;
      logic         [COUNT_W-1:0] rank;
      logic         [COUNT_W-1:0] eta_job;
      sym_t                       second;

      assign data = rec_rd_data_i[port];
      assign row = int'(check_row_q[port]);

      // Name the symbol that the returned position belongs to
      assign in_word = int'(data.unrel.pos) < int'(n_q);
      assign arrival = total - 1 - int'(data.unrel.pos);

      always_comb begin
        symbol = '0;
        for (int a = 0; a < SYMBOLS; a++) begin
          if (a == arrival) begin
            symbol = symbol_q[a];
          end
        end
      end

      // Count the symbols ahead of it, in all and among the non-erased ones
      always_comb begin
        index = '0;
        rank  = '0;
        for (int b = 0; b < SYMBOLS; b++) begin
          if ((b >= first) && (b < total) && (b != arrival) && ahead(
                  symbol_q[b], b, symbol, arrival
              )) begin
            index = index + 1'b1;
            if (!symbol_q[b].erased) begin
              rank = rank + 1'b1;
            end
          end
        end
      end

      assign second = symbol.hard ^ (sym_t'(1) << symbol.weak_bit);

      // Ranks that the test vectors use: min(eta_job, n - k - rho)
      always_comb begin
        eta_job = COUNT_W'(eta_q);
        if (int'(rho) >= int'(parity_q)) begin
          eta_job = '0;
        end else if (int'(eta_q) > int'(parity_q) - int'(rho)) begin
          eta_job = COUNT_W'(int'(parity_q) - int'(rho));
        end
      end

      // Row r holds the symbol with exactly r symbols ahead of it
      `SEL_CHECK(p_record_pos, !check_q[port] || (in_word && (int'(index) == row)))
      `SEL_CHECK(p_record_symbol,
                 !check_q[port] || ((data.unrel.hard == symbol.hard) && (data.unrel.second == second)
                 && (data.unrel.erased == symbol.erased)))
      `SEL_CHECK(p_record_syndrome, !check_q[port] || (data.syndrome == syn_q[row]))

      // A non-erased row holds the rank that follows the erased rows
      `SEL_CHECK(p_rank, !check_q[port] || data.unrel.erased || (int'(rank) + int'(rho) == row))
      `SEL_CHECK(p_eta,
                 !(check_q[port] && (row >= int'(rho)) && (row < int'(rho) + int'(eta_job)))
                 || !data.unrel.erased)
    end

    assign checks_o = check_q;
  end else begin : g_no_data
    assign checks_o = '0;
  end

  // Record done only for an admitted job that was not aborted, once, after its rows
  `SEL_CHECK(
      p_done_known,
      !(rec_done_valid_i && (state_q != TRACK_IDLE) && (rec_done_job_i == job_q)) || ((state_q == TRACK_WAIT) && decided_q && admitted_q && !aborted_q))

  // Every admitted record is done within LATENCY cycles of the last row
  `SEL_CHECK(
      p_progress,
      !((state_q == TRACK_WAIT) && decided_q && admitted_q && !aborted_q) || (int'(age_q) <= LATENCY))

endmodule : brc_sel_check
