// Encoder generator builder

`include "brc_assert.svh"

module brc_enc_gen
  import brc_pkg::*;
  import brc_gf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input brc_profile_t [PROFILES-1:0] profiles_i,

    // Built tables, with coefficient j of g at index PAR_MAX - (n - k) + j
    output logic                             ready_o,
    output gf_t  [PROFILES-1:0][PAR_MAX-1:0] generator_o,
    output gf_t  [PROFILES-1:0][        2:0] lookahead_o
);

  localparam int PROFILE_INDEX_W = $clog2(PROFILES);

  typedef enum logic [1:0] {
    BUILD_IDLE,
    BUILD_MULTIPLY,
    BUILD_LOOKAHEAD,
    BUILD_STORE
  } build_state_e;

  // Code fields a table depends on
  typedef struct packed {
    logic           enable;
    logic [N_W-1:0] n;
    logic [N_W-1:0] k;
  } key_t;

  build_state_e                                    state_q;
  build_state_e                                    state_d;
  logic                                            built_q;
  logic                                            built_d;
  key_t         [       PROFILES-1:0]              key_q;
  key_t         [       PROFILES-1:0]              key_now;
  logic         [PROFILE_INDEX_W-1:0]              profile_q;
  logic         [PROFILE_INDEX_W-1:0]              profile_d;
  logic         [          PAR_W-1:0]              step_q;
  logic         [          PAR_W-1:0]              step_d;
  gf_t                                             root_q;
  gf_t                                             root_d;
  gf_t          [          PAR_MAX:0]              poly_q;
  gf_t          [          PAR_MAX:0]              poly_d;
  gf_t                                             top_square_q;
  gf_t          [       PROFILES-1:0][PAR_MAX-1:0] generator_q;
  gf_t          [       PROFILES-1:0][        2:0] lookahead_q;
  logic                                            changed;
  logic         [          PAR_W-1:0]              parity;

  // Compare the active profiles with the built ones
  always_comb begin
    for (int p = 0; p < PROFILES; p++) begin
      key_now[p] = '{enable: profiles_i[p].enable, n: profiles_i[p].n, k: profiles_i[p].k};
    end
  end

  assign changed = !built_q || (key_now != key_q);
  assign parity  = PAR_W'(profiles_i[profile_q].n - profiles_i[profile_q].k);

  // Step the build
  always_comb begin
    state_d   = state_q;
    built_d   = built_q;
    profile_d = profile_q;
    step_d    = step_q;
    root_d    = root_q;
    poly_d    = poly_q;

    unique case (state_q)
      BUILD_IDLE: begin
        if (changed) begin
          built_d = 1'b0;
          profile_d = '0;
          step_d = '0;
          root_d = gf_t'(2);
          poly_d = '0;
          poly_d[PAR_MAX] = gf_t'(1);
          state_d = BUILD_MULTIPLY;
        end
      end

      BUILD_MULTIPLY: begin
        // Multiply by (x + alpha^j), keeping the leading one at the top
        if (profiles_i[profile_q].enable && (step_q < parity)) begin
          for (int i = 0; i < PAR_MAX; i++) begin
            poly_d[i] = poly_q[i] ^ gf_mul(root_q, poly_q[i+1]);
          end
          root_d = gf_mul_alpha(root_q);
          step_d = step_q + 1'b1;
        end else begin
          state_d = BUILD_LOOKAHEAD;
        end
      end

      BUILD_LOOKAHEAD: begin
        state_d = BUILD_STORE;
      end

      BUILD_STORE: begin
        step_d = '0;
        root_d = gf_t'(2);
        poly_d = '0;
        poly_d[PAR_MAX] = gf_t'(1);
        if (profile_q == PROFILE_INDEX_W'(PROFILES - 1)) begin
          built_d = 1'b1;
          state_d = BUILD_IDLE;
        end else begin
          profile_d = profile_q + 1'b1;
          state_d   = BUILD_MULTIPLY;
        end
      end

      default: state_d = BUILD_IDLE;
    endcase

    // Restart when a profile changes under the build
    if ((state_q != BUILD_IDLE) && (key_now != key_q)) begin
      profile_d = '0;
      step_d = '0;
      root_d = gf_t'(2);
      poly_d = '0;
      poly_d[PAR_MAX] = gf_t'(1);
      built_d = 1'b0;
      state_d = BUILD_MULTIPLY;
    end
  end

  // Hold the build state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= BUILD_IDLE;
      built_q   <= 1'b0;
      key_q     <= '0;
      profile_q <= '0;
      step_q    <= '0;
    end else begin
      state_q   <= state_d;
      built_q   <= built_d;
      profile_q <= profile_d;
      step_q    <= step_d;
      if ((state_q == BUILD_IDLE) && changed) begin
        key_q <= key_now;
      end else if ((state_q != BUILD_IDLE) && (key_now != key_q)) begin
        key_q <= key_now;
      end
    end
  end

  // Store the polynomial and its look-ahead terms c1 = g[p-1], c2 = g[p-1]^2 + g[p-2] and
  // c3 = g[p-1]^3 + g[p-3]
  always_ff @(posedge clk_i) begin
    root_q       <= root_d;
    poly_q       <= poly_d;
    top_square_q <= gf_mul(poly_q[PAR_MAX-1], poly_q[PAR_MAX-1]);
    if (state_q == BUILD_LOOKAHEAD) begin
      generator_q[profile_q]    <= poly_q[PAR_MAX-1:0];
      lookahead_q[profile_q][0] <= poly_q[PAR_MAX-1];
      lookahead_q[profile_q][1] <= top_square_q ^ poly_q[PAR_MAX-2];
      lookahead_q[profile_q][2] <= gf_mul(top_square_q, poly_q[PAR_MAX-1]) ^ poly_q[PAR_MAX-3];
    end
  end

  assign ready_o     = built_q && !changed;
  assign generator_o = generator_q;
  assign lookahead_o = lookahead_q;

  // Check the build
  `BRC_ASSERT(a_step_range, step_q <= PAR_W'(PAR_MAX), clk_i, rst_ni)
  `BRC_ASSERT(a_leading_one, (state_q == BUILD_IDLE) || (poly_q[PAR_MAX] == gf_t'(1)), clk_i,
              rst_ni)
  `BRC_ASSERT_KNOWN(a_ready_known, ready_o, clk_i, rst_ni)

`ifndef BRC_NO_ASSERT
  // Count the cycles of one build, which must end within 1,024
  localparam int BUILD_LIMIT = 1024;

  logic [$clog2(BUILD_LIMIT):0] build_cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      build_cycles_q <= '0;
    end else if (ready_o) begin
      build_cycles_q <= '0;
    end else if (build_cycles_q != '1) begin
      build_cycles_q <= build_cycles_q + 1'b1;
    end
  end

  `BRC_ASSERT(a_build_limit, 32'(build_cycles_q) < BUILD_LIMIT, clk_i, rst_ni)
`endif

endmodule : brc_enc_gen
