// Steering balance bias

module fl_steer_bias
  import fl_pkg::*;
(
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic     [RENAME_WIDTH-1:0]                    i_steer_taken,
    input  cluster_t [RENAME_WIDTH-1:0]                    i_steer_cluster,
    input  logic     [NUM_CLUSTERS-1:0][SCHED_COUNT_W-1:0] i_sched_occupancy,
    output logic     [RENAME_WIDTH-1:0]                    o_swap,
    output cluster_t [RENAME_WIDTH-1:0]                    o_target,
    output cluster_t [NUM_CLUSTERS-1:0]                    o_rank,
    output cluster_t [NUM_CLUSTERS-1:0][ NUM_CLUSTERS-1:0] o_single_pick
);

  localparam int WINDOW_W = $clog2(UNBALANCE_WINDOW);
  localparam int WINDOW_COUNT_W = WINDOW_W + 1;
  localparam int LOAD_W = WINDOW_COUNT_W + 1;
  localparam int SLOT_COUNT_W = SLOT_W + 1;
  localparam int LFSR_W = 32;
  localparam logic [LFSR_W-1:0] LFSR_SEED = 32'h5EED_C1A5;
  localparam int SWAP_BASE = 0;
  localparam int COIN_BASE = RENAME_WIDTH;
  localparam int PICK_BASE = 2 * RENAME_WIDTH;

  // Advance the LFSR by its full width, so every cycle draws fresh bits.
  // The polynomial x^32 + x^31 + x^30 + x^10 + 1 is primitive.
  function automatic logic [LFSR_W-1:0] lfsr_advance(logic [LFSR_W-1:0] state);
    logic [LFSR_W-1:0] next;
    next = state;
    for (int step = 0; step < LFSR_W; step++) begin
      next = {next[LFSR_W-2:0], next[31] ^ next[21] ^ next[1] ^ next[0]};
    end
    return next;
  endfunction

  // Pick a cluster for a single source from one rank. A rank that names the one
  // cluster reading neither lane from the home subset falls back to the least
  // loaded cluster that can.
  function automatic cluster_t fit_rank(cluster_t [NUM_CLUSTERS-1:0] rank, int place,
                                        cluster_t home);
    cluster_t blocked;
    blocked = home ^ 2'b11;
    if (rank[place] != blocked) begin
      return rank[place];
    end else if (rank[0] != blocked) begin
      return rank[0];
    end
    return rank[1];
  endfunction

  // Ranking after reset
  function automatic cluster_t [NUM_CLUSTERS-1:0] reset_rank();
    cluster_t [NUM_CLUSTERS-1:0] rank;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      rank[c] = cluster_t'(c);
    end
    return rank;
  endfunction

  logic     [      LFSR_W-1:0]                     lfsr_r;
  logic     [    WINDOW_W-1:0]                     fill_r;
  logic     [    WINDOW_W-1:0]                     fill_nxt;
  logic     [NUM_CLUSTERS-1:0][WINDOW_COUNT_W-1:0] window_count_r;
  logic     [NUM_CLUSTERS-1:0][WINDOW_COUNT_W-1:0] window_count_nxt;
  logic     [RENAME_WIDTH-1:0]                     taken_r;
  cluster_t [RENAME_WIDTH-1:0]                     cluster_r;
  logic     [RENAME_WIDTH-1:0]                     past_end;
  logic                                            window_wrap;
  logic     [SLOT_COUNT_W-1:0]                     steer_count;
  logic     [NUM_CLUSTERS-1:0][  SLOT_COUNT_W-1:0] add_before;
  logic     [NUM_CLUSTERS-1:0][  SLOT_COUNT_W-1:0] add_after;
  logic     [NUM_CLUSTERS-1:0][        LOAD_W-1:0] load;
  logic     [NUM_CLUSTERS-1:0][  NUM_CLUSTERS-1:0] ahead;
  cluster_t [NUM_CLUSTERS-1:0]                     rank_nxt;
  cluster_t [NUM_CLUSTERS-1:0]                     rank_r;
  cluster_t [NUM_CLUSTERS-1:0][  NUM_CLUSTERS-1:0] single_pick_nxt;
  cluster_t [NUM_CLUSTERS-1:0][  NUM_CLUSTERS-1:0] single_pick_r;
  logic     [RENAME_WIDTH-1:0]                     swap_nxt;
  logic     [RENAME_WIDTH-1:0]                     swap_r;
  cluster_t [RENAME_WIDTH-1:0]                     target_nxt;
  cluster_t [RENAME_WIDTH-1:0]                     target_r;

  // Count the slots steered in the previous cycle. Registering them first keeps
  // the window counters off the steering stage's own path, at the cost of one
  // more cycle of lag in the ranking.
  always_comb begin
    steer_count = SLOT_COUNT_W'($countones(taken_r));
    for (int slot = 0; slot < RENAME_WIDTH; slot++) begin
      past_end[slot] = (LOAD_W'(fill_r) + LOAD_W'(slot)) >= LOAD_W'(UNBALANCE_WINDOW);
    end
    window_wrap = (LOAD_W'(fill_r) + LOAD_W'(steer_count)) >= LOAD_W'(UNBALANCE_WINDOW);
    fill_nxt = fill_r + WINDOW_W'(steer_count);
  end

  // Count micro-ops per cluster in the current window
  always_comb begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      add_before[c] = '0;
      add_after[c]  = '0;
      for (int slot = 0; slot < RENAME_WIDTH; slot++) begin
        if (taken_r[slot] && cluster_r[slot] == cluster_t'(c)) begin
          if (past_end[slot]) begin
            add_after[c] = add_after[c] + 1'b1;
          end else begin
            add_before[c] = add_before[c] + 1'b1;
          end
        end
      end
      if (window_wrap) begin
        window_count_nxt[c] = WINDOW_COUNT_W'(add_after[c]);
      end else begin
        window_count_nxt[c] = window_count_r[c] + WINDOW_COUNT_W'(add_before[c]);
      end
    end
  end

  // Rank clusters by window count plus scheduler occupancy
  always_comb begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      load[c] = LOAD_W'(window_count_r[c]) + LOAD_W'(i_sched_occupancy[c]);
    end
    for (int a = 0; a < NUM_CLUSTERS; a++) begin
      for (int b = 0; b < NUM_CLUSTERS; b++) begin
        ahead[a][b] = (load[a] < load[b]) || ((load[a] == load[b]) && (a < b));
      end
    end
    rank_nxt = '0;
    for (int a = 0; a < NUM_CLUSTERS; a++) begin
      logic [CLUSTER_W:0] place;
      place = '0;
      for (int b = 0; b < NUM_CLUSTERS; b++) begin
        if (ahead[b][a]) begin
          place = place + 1'b1;
        end
      end
      rank_nxt[place[CLUSTER_W-1:0]] = cluster_t'(a);
    end
  end

  // Fit each rank to each home subset of a single source
  always_comb begin
    for (int place = 0; place < NUM_CLUSTERS; place++) begin
      for (int home = 0; home < NUM_CLUSTERS; home++) begin
        single_pick_nxt[place][home] = fit_rank(rank_nxt, place, cluster_t'(home));
      end
    end
  end

  // Draw swap and target per slot. Half the targets go to the least
  // loaded cluster and half are uniform, because a target that always
  // follows the ranking lags the counts and overshoots.
  always_comb begin
    for (int slot = 0; slot < RENAME_WIDTH; slot++) begin
      swap_nxt[slot] = lfsr_r[SWAP_BASE+slot];
      if (lfsr_r[COIN_BASE+slot]) begin
        target_nxt[slot] = rank_nxt[0];
      end else begin
        target_nxt[slot] = lfsr_r[PICK_BASE+CLUSTER_W*slot+:CLUSTER_W];
      end
    end
  end

  // Register window, ranking and draws
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lfsr_r <= LFSR_SEED;
      taken_r <= '0;
      cluster_r <= '0;
      fill_r <= '0;
      window_count_r <= '0;
      rank_r <= reset_rank();
      for (int place = 0; place < NUM_CLUSTERS; place++) begin
        for (int home = 0; home < NUM_CLUSTERS; home++) begin
          single_pick_r[place][home] <= fit_rank(reset_rank(), place, cluster_t'(home));
        end
      end
      swap_r   <= '0;
      target_r <= '0;
    end else begin
      lfsr_r <= lfsr_advance(lfsr_r);
      taken_r <= i_steer_taken;
      cluster_r <= i_steer_cluster;
      fill_r <= fill_nxt;
      window_count_r <= window_count_nxt;
      rank_r <= rank_nxt;
      single_pick_r <= single_pick_nxt;
      swap_r <= swap_nxt;
      target_r <= target_nxt;
    end
  end

  assign o_swap = swap_r;
  assign o_target = target_r;
  assign o_rank = rank_r;
  assign o_single_pick = single_pick_r;

  // Assertions
  a_lfsr_alive :
  assert property (@(posedge clk) disable iff (!rst_n) lfsr_r != '0);

  a_taken_prefix :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((i_steer_taken + 1'b1) & i_steer_taken) == '0);

  a_window_total :
  assert property (@(posedge clk) disable iff (!rst_n)
    window_count_r[0] + window_count_r[1] + window_count_r[2] + window_count_r[3]
      == WINDOW_COUNT_W'(fill_r));

  a_rank_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rank_r[0] != rank_r[1]) && (rank_r[0] != rank_r[2]) && (rank_r[0] != rank_r[3])
      && (rank_r[1] != rank_r[2]) && (rank_r[1] != rank_r[3]) && (rank_r[2] != rank_r[3]));

endmodule
