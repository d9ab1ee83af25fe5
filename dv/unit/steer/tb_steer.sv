// Steering unit testbench

module tb_steer;
  import fl_pkg::*;

  localparam int SCHED_LIMIT = SCHED_DEPTH_DEFAULT;
  localparam int SCHED_DRAIN = 2;
  localparam int WINDOW = 128;
  localparam int BALANCE_LOW = 24;
  localparam int BALANCE_HIGH = 40;
  localparam int KNOWN_ISSUE_PERCENT = 85;
  localparam int MAX_ERRORS = 10;

  typedef enum int {
    GEN_RANDOM,
    GEN_FIXED,
    GEN_KERNEL,
    GEN_NO_WRITE,
    GEN_FORMS,
    GEN_PAIRS
  } gen_mode_e;

  logic                                             clk;
  logic                                             rst_n;
  logic       [RENAME_WIDTH-1:0]                    head_valid;
  uop_t       [RENAME_WIDTH-1:0]                    head_uop;
  logic       [RENAME_WIDTH-1:0][UOP_DECODED_W-1:0] head_data;
  count_t                                           pop_count;
  logic                                             group_valid;
  logic       [RENAME_WIDTH-1:0]                    group_slot_valid;
  uop_t       [RENAME_WIDTH-1:0]                    group_uop;
  count_t     [NUM_CLUSTERS-1:0]                    group_writers;
  logic                                             group_ready;
  count_t                                           group_placed;
  logic       [NUM_CLUSTERS-1:0][SCHED_COUNT_W-1:0] sched_occupancy;
  logic                                             flush;
  logic                                             restore_valid;
  areg_mask_t                                       restore_bit1;
  areg_mask_t                                       restore_bit0;

  fl_steer dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .i_head_valid      (head_valid),
      .i_head_data       (head_data),
      .o_pop_count       (pop_count),
      .o_group_valid     (group_valid),
      .o_group_slot_valid(group_slot_valid),
      .o_group_uop       (group_uop),
      .o_group_writers   (group_writers),
      .i_group_ready     (group_ready),
      .i_group_placed    (group_placed),
      .i_sched_occupancy (sched_occupancy),
      .i_flush           (flush),
      .i_restore_valid   (restore_valid),
      .i_restore_bit1    (restore_bit1),
      .i_restore_bit0    (restore_bit0)
  );

  // Send only the fields that decode fills, as the decode queue does
  always_comb begin
    for (int j = 0; j < RENAME_WIDTH; j++) begin
      head_data[j] = head_uop[j][$bits(uop_t)-1-:UOP_DECODED_W];
    end
  end

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Random source
  longint unsigned rng_state;

  function automatic int unsigned rand_below(int unsigned limit);
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return int'(rng_state[47:16] % limit);
  endfunction

  function automatic bit chance(int unsigned percent);
    return rand_below(100) < percent;
  endfunction

  // Decode queue and producer distance history
  uop_t queue[$];
  areg_t recent_rd[$];
  logic recent_write[$];
  int unsigned next_id;
  gen_mode_e gen_mode;
  int kernel_step;
  areg_t kernel_source;

  // Subset of every register, as the model sees it
  cluster_t model_subset[ARCH_REGS];

  // Last cycle as seen at the clock edge
  bit prev_reset;
  bit prev_valid;
  bit prev_ready;
  int prev_placed;
  bit prev_flush;
  logic [RENAME_WIDTH-1:0] prev_slot_valid;
  uop_t [RENAME_WIDTH-1:0] prev_uop;
  count_t [NUM_CLUSTERS-1:0] prev_writers;
  bit pending;
  int pending_count;
  int pending_heads;
  uop_t pending_head[RENAME_WIDTH];
  cluster_t pending_cut_cluster;
  cluster_t pending_pair_cluster;

  // Stimulus knobs
  bit running;
  int heads;
  int reset_remaining;
  bit flush_request;
  bit restore_due;
  areg_mask_t request_bit1;
  areg_mask_t request_bit0;
  int ready_percent;
  int flush_percent;
  int reset_percent;
  int head_limit;
  bit head_trim;
  bit occupancy_model;
  areg_mask_t next_restore_bit1;
  areg_mask_t next_restore_bit0;
  int occupancy[NUM_CLUSTERS];

  // Results
  int passed;
  int failed;
  int cover_form_swap[4][2];
  int cover_one_second[2];
  int cover_cut_ckpt;
  int cover_cut_fifth;
  int cover_cut_pair_last;
  int cover_cut_pair_fifth;
  int cover_cut_pair_early;
  int cover_pair_kept;
  int cover_in_group;
  int cover_same_subset;
  int cover_hold;
  int cover_partial;
  int cover_flush_drop;
  int cover_restore;
  int cover_reset;
  int cover_first_after_reset;
  int measure_count[NUM_CLUSTERS];
  int measure_fill;
  int measure_windows;
  int measure_unbalanced;
  int measure_uops;
  int measure_cycles;
  int measure_sum[NUM_CLUSTERS];
  bit measuring;
  int cycle_count;

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("steer: cycle %0d: %s", cycle_count, what);
      if (failed >= MAX_ERRORS) begin
        $fatal(1, "steer: too many failures");
      end
    end
  endfunction

  function automatic cluster_t home_subset(int areg);
    return cluster_t'(areg % NUM_CLUSTERS);
  endfunction

  // Build a micro-op and append it to the decode queue
  function automatic void push_uop(form_e form, logic s1_valid, areg_t s1, logic s2_valid,
                                   areg_t s2, areg_t rd, logic ckpt);
    uop_t uop;
    int   count;
    uop = '0;
    uop.pc = xlen_t'(next_id);
    next_id++;
    uop.word = insn_t'(rand_below(32'hffff_ffff));
    uop.cls = ckpt ? UC_BRANCH : UC_ALU;
    uop.op = ckpt ? OP_BEQ : OP_ADD;
    uop.form = form;
    uop.src1_valid = s1_valid;
    uop.src1 = s1_valid ? s1 : '0;
    uop.src2_valid = s2_valid;
    uop.src2 = s2_valid ? s2 : '0;
    uop.rd_valid = (rd != '0);
    uop.rd = rd;
    uop.use_imm = (form == FORM_ONE) || (form == FORM_NONE);
    uop.imm = 32'(rand_below(4096));
    uop.first = 1'b1;
    uop.last = 1'b1;
    uop.needs_ckpt = ckpt;
    count = recent_rd.size();
    for (int back = 1; back <= count; back++) begin
      if (uop.src1_valid && uop.src1_dist == '0 && recent_write[count-back]
          && recent_rd[count-back] == uop.src1) begin
        uop.src1_dist = dist_t'(back);
      end
      if (uop.src2_valid && uop.src2_dist == '0 && recent_write[count-back]
          && recent_rd[count-back] == uop.src2) begin
        uop.src2_dist = dist_t'(back);
      end
    end
    recent_rd.push_back(rd);
    recent_write.push_back(uop.rd_valid);
    if (recent_rd.size() > 7) begin
      void'(recent_rd.pop_front());
      void'(recent_write.pop_front());
    end
    queue.push_back(uop);
  endfunction

  // Append an AMO or SC as its data part, which reads rs2, and its address part, which reads
  // rs1 and writes rd
  function automatic void push_pair(areg_t rs1, areg_t rs2, areg_t rd, bit conditional);
    push_uop(rs2 != '0 ? FORM_ONE : FORM_NONE, 1'b0, '0, rs2 != '0, rs2, '0, 1'b0);
    queue[$].cls = UC_STDATA;
    queue[$].op = OP_STDATA;
    queue[$].last = 1'b0;
    push_uop(rs1 != '0 ? FORM_ONE : FORM_NONE, rs1 != '0, rs1, 1'b0, '0, rd, 1'b0);
    queue[$].cls = conditional ? UC_SC : UC_AMO;
    queue[$].op = conditional ? OP_SC : OP_AMOADD;
    queue[$].first = 1'b0;
  endfunction

  // Pick a source, often a recent destination so producers fall in the group
  function automatic areg_t pick_source();
    if (recent_rd.size() != 0 && chance(40)) begin
      return recent_rd[rand_below(recent_rd.size())];
    end
    return areg_t'(rand_below(ARCH_REGS));
  endfunction

  // Generate one micro-op in the current mode
  function automatic void generate_uop();
    form_e form;
    areg_t s1;
    areg_t s2;
    areg_t rd;
    logic ckpt;
    int kind;
    case (gen_mode)
      GEN_KERNEL: begin
        if (kernel_step % 4 == 3) begin
          push_uop(FORM_NONE, 1'b0, '0, 1'b0, '0, areg_t'(5 + rand_below(27)), 1'b0);
        end else begin
          push_uop(FORM_ONE, 1'b1, kernel_source, 1'b0, '0, areg_t'(5 + rand_below(27)), 1'b0);
        end
        kernel_step++;
      end
      // Fixed pairs in subset 0 fill cluster 0 under the reset mapping, and AMO and SC
      // sources in subset 0 often send the address part there as well
      GEN_PAIRS: begin
        if (chance(35)) begin
          push_pair(areg_t'(4 * (1 + rand_below(7))), areg_t'(4 * rand_below(8)), areg_t'(0), chance(50));
        end else begin
          push_uop(FORM_FIXED, 1'b1, areg_t'(4 * (1 + rand_below(7))), 1'b1,
                   areg_t'(4 * (1 + rand_below(7))), areg_t'(0), 1'b0);
        end
      end
      GEN_FIXED: begin
        s1 = areg_t'(1 + rand_below(31));
        s2 = areg_t'(1 + rand_below(31));
        if (recent_rd.size() != 0 && chance(50)) s1 = recent_rd[rand_below(recent_rd.size())];
        if (recent_rd.size() != 0 && chance(50)) s2 = recent_rd[rand_below(recent_rd.size())];
        if (s1 == '0) s1 = areg_t'(1);
        if (s2 == '0) s2 = areg_t'(2);
        push_uop(FORM_FIXED, 1'b1, s1, 1'b1, s2, areg_t'(rand_below(32)), chance(8));
      end
      default: begin
        kind = rand_below(gen_mode == GEN_FORMS ? 4 : 8);
        if (gen_mode == GEN_RANDOM && chance(6)) begin
          push_pair(pick_source(), pick_source(), areg_t'(rand_below(32)), chance(50));
          return;
        end
        ckpt = chance(8);
        s1   = pick_source();
        s2   = pick_source();
        rd   = (gen_mode == GEN_NO_WRITE) ? areg_t'(0) : areg_t'(rand_below(32));
        case (kind)
          0, 4: form = FORM_NONE;
          1, 5, 6: form = FORM_ONE;
          2, 7: form = FORM_COMMUTE;
          default: form = FORM_FIXED;
        endcase
        if (gen_mode == GEN_FORMS && form == FORM_COMMUTE && chance(30)) begin
          s2 = s1;
        end
        if (form == FORM_NONE) begin
          push_uop(FORM_NONE, 1'b0, '0, 1'b0, '0, rd, ckpt);
        end else if (form == FORM_ONE) begin
          if (s1 == '0) s1 = areg_t'(1 + rand_below(31));
          if (chance(25)) begin
            push_uop(FORM_ONE, 1'b0, '0, 1'b1, s1, rd, ckpt);
          end else begin
            push_uop(FORM_ONE, 1'b1, s1, 1'b0, '0, rd, ckpt);
          end
        end else if (s1 == '0 && s2 == '0) begin
          push_uop(FORM_NONE, 1'b0, '0, 1'b0, '0, rd, ckpt);
        end else if (s1 == '0) begin
          push_uop(FORM_ONE, 1'b0, '0, 1'b1, s2, rd, ckpt);
        end else if (s2 == '0) begin
          push_uop(FORM_ONE, 1'b1, s1, 1'b0, '0, rd, ckpt);
        end else begin
          push_uop(form, 1'b1, s1, 1'b1, s2, rd, ckpt);
        end
      end
    endcase
  endfunction

  // Clusters a micro-op may use, from its sources before any swap
  function automatic logic [NUM_CLUSTERS-1:0] legal_set(form_e form, logic s1_valid, areg_t s1_reg,
                                                        logic s2_valid, areg_t s2_reg,
                                                        cluster_t table_in[ARCH_REGS]);
    logic [NUM_CLUSTERS-1:0] legal;
    cluster_t s1;
    cluster_t s2;
    s1 = table_in[s1_reg];
    s2 = table_in[s2_reg];
    legal = '0;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      bit plain;
      bit swapped;
      plain = (!s1_valid || c[1] == s1[1]) && (!s2_valid || c[0] == s2[0]);
      swapped = (!s2_valid || c[1] == s2[1]) && (!s1_valid || c[0] == s1[0]);
      legal[c] = plain || ((form == FORM_ONE || form == FORM_COMMUTE) && swapped);
    end
    return legal;
  endfunction

  function automatic void clear_queue();
    queue.delete();
    recent_rd.delete();
    recent_write.delete();
  endfunction

  function automatic void reset_model();
    for (int r = 0; r < ARCH_REGS; r++) begin
      model_subset[r] = home_subset(r);
    end
    clear_queue();
    pending = 0;
    kernel_step = 0;
  endfunction

  // Check a group that was popped in the previous cycle
  function automatic void check_group();
    cluster_t table_now[ARCH_REGS];
    int count[NUM_CLUSTERS];
    int writers[NUM_CLUSTERS];
    uop_t expect_uop;
    uop_t out;
    uop_t in;
    logic [NUM_CLUSTERS-1:0] legal;
    table_now = model_subset;
    count = '{default: 0};
    writers = '{default: 0};
    check(group_valid, "popped group missing");
    for (int slot = 0; slot < RENAME_WIDTH; slot++) begin
      check(group_slot_valid[slot] == (slot < pending_count), "slot valid mismatch");
    end
    for (int slot = 0; slot < pending_count; slot++) begin
      in = pending_head[slot];
      out = group_uop[slot];
      expect_uop = in;
      if (out.swap) begin
        expect_uop.src1_valid = in.src2_valid;
        expect_uop.src1 = in.src2;
        expect_uop.src1_dist = in.src2_dist;
        expect_uop.src2_valid = in.src1_valid;
        expect_uop.src2 = in.src1;
        expect_uop.src2_dist = in.src1_dist;
      end
      expect_uop.cluster = out.cluster;
      expect_uop.swap = out.swap;
      check(out == expect_uop, $sformatf("slot %0d payload or swap exchange wrong", slot));
      check(!out.swap || in.form == FORM_ONE || in.form == FORM_COMMUTE, $sformatf(
            "slot %0d swapped with form %s", slot, in.form.name()));
      legal = legal_set(in.form, in.src1_valid, in.src1, in.src2_valid, in.src2, table_now);
      check(legal[out.cluster], $sformatf(
            "slot %0d cluster %0d outside legal set %b", slot, out.cluster, legal));
      check(!out.src1_valid || out.cluster[1] == table_now[out.src1][1], $sformatf(
            "slot %0d lane 1 source subset does not match cluster bit 1", slot));
      check(!out.src2_valid || out.cluster[0] == table_now[out.src2][0], $sformatf(
            "slot %0d lane 2 source subset does not match cluster bit 0", slot));
      if (in.src1_valid && in.src2_valid && table_now[in.src1] == table_now[in.src2]) begin
        check(!out.swap, $sformatf("slot %0d swapped with both sources in one subset", slot));
        check(out.cluster == table_now[in.src1], "both sources in one subset, wrong cluster");
        cover_same_subset++;
      end
      if ((in.src1_valid && in.src1_dist != 0 && int'(in.src1_dist) <= slot)
          || (in.src2_valid && in.src2_dist != 0 && int'(in.src2_dist) <= slot)) begin
        cover_in_group++;
      end
      check(!in.needs_ckpt || slot == pending_count - 1, "group continues past a checkpoint");
      if (in.cls == UC_STDATA) begin
        check(slot + 1 < pending_count && pending_head[slot+1].cls inside {UC_AMO, UC_SC},
              $sformatf("data part in slot %0d leaves the group without its address part", slot));
        check(slot < CLUSTER_GROUP_LIMIT - 1, $sformatf("data part kept in slot %0d", slot));
        cover_pair_kept++;
      end
      cover_form_swap[in.form][out.swap]++;
      if (in.form == FORM_ONE && in.src2_valid) cover_one_second[out.swap]++;
      count[out.cluster]++;
      check(count[out.cluster] <= CLUSTER_GROUP_LIMIT, "more than four micro-ops for one cluster");
      if (in.rd_valid) begin
        writers[out.cluster]++;
        table_now[in.rd] = out.cluster;
      end
    end
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      check(int'(group_writers[c]) == writers[c], $sformatf("writer count of cluster %0d", c));
    end

    // Check the reason for a cut before the last head entry
    if (pending_count < pending_heads) begin
      if (pending_head[pending_count-1].needs_ckpt) begin
        cover_cut_ckpt++;
      end else if (pending_head[pending_count].cls == UC_STDATA &&
                   count[pending_cut_cluster] < CLUSTER_GROUP_LIMIT) begin
        // A data part that fits is cut only past the third slot, where its address part
        // might be the fifth micro-op of its cluster or fall past the last slot
        check(pending_count >= CLUSTER_GROUP_LIMIT - 1, $sformatf(
              "data part cut at slot %0d, where its address part always fits", pending_count));
        if (pending_count == RENAME_WIDTH - 1) begin
          cover_cut_pair_last++;
        end else begin
          count[pending_cut_cluster]++;
          if (count[pending_pair_cluster] == CLUSTER_GROUP_LIMIT) cover_cut_pair_fifth++;
          count[pending_cut_cluster]--;
          cover_cut_pair_early++;
        end
      end else begin
        legal = legal_set(
            pending_head[pending_count].form,
            pending_head[pending_count].src1_valid,
            pending_head[pending_count].src1,
            pending_head[pending_count].src2_valid,
            pending_head[pending_count].src2,
            table_now
        );
        check(legal[pending_cut_cluster], "cut slot has an illegal cluster");
        check(count[pending_cut_cluster] == CLUSTER_GROUP_LIMIT, $sformatf(
              "cut at slot %0d with no full cluster", pending_count));
        cover_cut_fifth++;
      end
    end
    model_subset = table_now;
  endfunction

  // Compare the model with the vectors in the design
  function automatic void check_vectors();
    bit same;
    same = 1;
    for (int r = 1; r < ARCH_REGS; r++) begin
      if (dut.bit1_r[r] !== model_subset[r][1] || dut.bit0_r[r] !== model_subset[r][0]) begin
        same = 0;
      end
    end
    check(same, "subset vectors differ from the model");
  endfunction

  // Count accepted micro-ops in windows of 128
  function automatic void measure_group();
    for (int slot = 0; slot < RENAME_WIDTH; slot++) begin
      if (group_slot_valid[slot]) begin
        measure_count[group_uop[slot].cluster]++;
        measure_sum[group_uop[slot].cluster]++;
        measure_fill++;
        measure_uops++;
        if (measure_fill == WINDOW) begin
          bit unbalanced;
          unbalanced = 0;
          for (int c = 0; c < NUM_CLUSTERS; c++) begin
            if (measure_count[c] < BALANCE_LOW || measure_count[c] > BALANCE_HIGH) unbalanced = 1;
            measure_count[c] = 0;
          end
          measure_windows++;
          if (unbalanced) measure_unbalanced++;
          measure_fill = 0;
        end
      end
    end
  endfunction

  // Check the rest of a group that rename placed in part
  function automatic void check_rest();
    logic [RENAME_WIDTH-1:0] rest_valid;
    count_t [NUM_CLUSTERS-1:0] rest_writers;
    bit uop_ok;
    rest_valid = prev_slot_valid >> prev_placed;
    rest_writers = '0;
    uop_ok = 1;
    for (int slot = 0; slot < RENAME_WIDTH; slot++) begin
      if (rest_valid[slot]) begin
        if (group_uop[slot] != prev_uop[slot+prev_placed]) uop_ok = 0;
        if (prev_uop[slot+prev_placed].rd_valid) begin
          rest_writers[prev_uop[slot+prev_placed].cluster]++;
        end
      end
    end
    check(group_valid && group_slot_valid == rest_valid && uop_ok && group_writers == rest_writers,
          "rest of a partly placed group moved to the front");
  endfunction

  // Check outputs registered at the last edge
  function automatic void check_outputs();
    cycle_count++;
    if (cycle_count == 1) begin
      pending = 0;
      return;
    end
    if (prev_reset) begin
      check(!group_valid && group_slot_valid == '0, "group valid after reset");
    end else if (prev_valid && !prev_ready && !prev_flush && prev_placed != 0) begin
      check_rest();
      check(!pending, "popped while the group register was full");
      cover_partial++;
    end else if (prev_valid && !prev_ready && !prev_flush) begin
      check(
          group_valid && group_slot_valid == prev_slot_valid && group_uop == prev_uop
            && group_writers == prev_writers,
          "group changed while not taken");
      check(!pending, "popped while the group register was full");
      cover_hold++;
    end else if (pending) begin
      check_group();
    end else begin
      check(!group_valid, "group valid without a pop");
    end
    pending = 0;
    check_vectors();
  endfunction

  // Drive the inputs of one cycle
  function automatic void drive_inputs();
    areg_mask_t bit1;
    areg_mask_t bit0;

    // Reset, flush and restore
    if (reset_remaining == 0 && reset_percent != 0 && rand_below(1000) < reset_percent) begin
      reset_remaining = 1 + rand_below(3);
    end
    rst_n = (reset_remaining == 0);
    if (reset_remaining != 0) reset_remaining--;
    flush = 1'b0;
    restore_valid = 1'b0;
    if (restore_due) begin
      restore_valid = 1'b1;
      restore_bit1  = next_restore_bit1;
      restore_bit0  = next_restore_bit0;
      restore_due   = 0;
    end else if (flush_request || chance(flush_percent)) begin
      flush = 1'b1;
      restore_due = 1;
      if (flush_request) begin
        next_restore_bit1 = request_bit1;
        next_restore_bit0 = request_bit0;
      end else begin
        bit1 = areg_mask_t'(rand_below(32'hffff_ffff));
        bit0 = areg_mask_t'(rand_below(32'hffff_ffff));
        next_restore_bit1 = bit1;
        next_restore_bit0 = bit0;
      end
      flush_request = 0;
    end
    if (!rst_n) restore_due = 0;

    // Decode queue head
    while (queue.size() < 3 * RENAME_WIDTH) generate_uop();
    heads = (head_limit < queue.size()) ? head_limit : queue.size();
    if (head_trim && !prev_reset && chance(10)) heads = rand_below(heads + 1);

    // Decode writes both parts of an AMO or SC at once, so a data part is never the last entry
    if (heads > 0 && heads < RENAME_WIDTH && queue[heads-1].cls == UC_STDATA) heads++;
    for (int slot = 0; slot < RENAME_WIDTH; slot++) begin
      head_valid[slot] = slot < heads;
      head_uop[slot]   = queue[slot];
    end

    // Rename readiness and scheduler occupancy
    if (occupancy_model) begin
      bit fits;
      fits = 1;
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        int need;
        need = 0;
        for (int slot = 0; slot < RENAME_WIDTH; slot++) begin
          if (group_slot_valid[slot] && group_uop[slot].cluster == cluster_t'(c)) need++;
        end
        if (occupancy[c] + need > SCHED_LIMIT) fits = 0;
        sched_occupancy[c] = SCHED_COUNT_W'(occupancy[c]);
      end
      group_ready = group_valid && fits;
    end else begin
      group_ready = group_valid && chance(ready_percent);
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        sched_occupancy[c] = SCHED_COUNT_W'(rand_below(SCHED_LIMIT + 1));
      end
    end

    // Let rename place only the front of a held group now and then
    group_placed = '0;
    if (!occupancy_model && rst_n && group_valid && !group_ready && !flush && !restore_valid &&
        $countones(group_slot_valid) > 1 && chance(30)) begin
      group_placed = count_t'(1 + rand_below($countones(group_slot_valid) - 1));
    end
  endfunction

  // Sample the pop and model the clock edge
  function automatic void sample_edge();
    bit can_take;
    int popped;
    can_take = rst_n && (!group_valid || group_ready) && !flush && !restore_valid;
    popped   = int'(pop_count);
    check(popped <= heads, "pop count exceeds valid head entries");
    if (!can_take || heads == 0) begin
      check(popped == 0, "pop while steering cannot advance");
    end else begin
      check(popped != 0, "no pop although the group register is free");
      if (prev_reset) cover_first_after_reset++;
    end
    if (popped > 0) begin
      pending = 1;
      pending_count = popped;
      pending_heads = heads;
      for (int slot = 0; slot < RENAME_WIDTH; slot++) begin
        pending_head[slot] = head_uop[slot];
      end
      pending_cut_cluster = (popped < RENAME_WIDTH) ? dut.slot_cluster[popped] : '0;
      pending_pair_cluster = (popped < RENAME_WIDTH - 1) ? dut.slot_cluster[popped+1] : '0;
      for (int slot = 0; slot < popped; slot++) void'(queue.pop_front());
    end

    // Rename and scheduler side
    if (measuring && group_valid && group_ready && !flush && rst_n) begin
      measure_group();
    end
    if (occupancy_model) begin
      if (group_valid && group_ready && !flush && rst_n) begin
        for (int slot = 0; slot < RENAME_WIDTH; slot++) begin
          if (group_slot_valid[slot]) occupancy[group_uop[slot].cluster]++;
        end
      end
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        occupancy[c] = (occupancy[c] > SCHED_DRAIN) ? occupancy[c] - SCHED_DRAIN : 0;
      end
      if (measuring && rst_n) measure_cycles++;
    end

    // Registered state after the edge
    prev_reset = !rst_n;
    prev_valid = group_valid;
    prev_ready = group_ready;
    prev_placed = int'(group_placed);
    prev_flush = flush;
    prev_slot_valid = group_slot_valid;
    prev_uop = group_uop;
    prev_writers = group_writers;
    if (!rst_n) begin
      reset_model();
      cover_reset++;
    end else begin
      if (flush) begin
        clear_queue();
        if (group_valid) cover_flush_drop++;
      end
      if (restore_valid) begin
        for (int r = 1; r < ARCH_REGS; r++) begin
          model_subset[r] = {restore_bit1[r], restore_bit0[r]};
        end
        cover_restore++;
      end
    end
  endfunction

  always @(negedge clk) begin
    if (running) begin
      check_outputs();
      drive_inputs();
    end
  end

  always @(posedge clk) begin
    if (running) sample_edge();
  end

  // Wait for cycles, resuming between edges
  task automatic wait_cycles(int cycles);
    repeat (cycles) @(posedge clk);
    #2;
  endtask

  // Flush, then restore the given mapping
  task automatic flush_to(areg_mask_t bit1, areg_mask_t bit0);
    request_bit1  = bit1;
    request_bit0  = bit0;
    flush_request = 1;
    wait_cycles(2);
  endtask

  // Run a measured stream through a scheduler model
  task automatic measure(gen_mode_e mode, int windows, string name);
    gen_mode = mode;
    occupancy_model = 1;
    occupancy = '{default: 0};
    measure_count = '{default: 0};
    measure_sum = '{default: 0};
    measure_fill = 0;
    measure_windows = 0;
    measure_unbalanced = 0;
    measure_uops = 0;
    measure_cycles = 0;
    measuring = 1;
    reset_remaining = 2;
    while (measure_windows < windows) wait_cycles(1);
    measuring = 0;
    occupancy_model = 0;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      check(measure_sum[c] > 0, $sformatf("measured stream reaches cluster %0d", c));
    end
    $display(
        "steer: unbalance %-8s %5.1f%% of %0d windows, %4.2f micro-ops per cycle, per cluster %0d %0d %0d %0d",
        name, 100.0 * real'(measure_unbalanced) / real'(measure_windows), measure_windows,
        real'(measure_uops) / real'(measure_cycles), measure_sum[0], measure_sum[1],
        measure_sum[2], measure_sum[3]);
    if (measure_unbalanced * 100 > measure_windows * KNOWN_ISSUE_PERCENT) begin
      $display("steer: unbalance %s is above %0d%%, a known issue", name, KNOWN_ISSUE_PERCENT);
    end
  endtask

  initial begin
    int seed;
    areg_mask_t home_bit1;
    areg_mask_t home_bit0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ longint'(seed);
    passed = 0;
    failed = 0;
    cycle_count = 0;
    next_id = 0;
    gen_mode = GEN_RANDOM;
    kernel_source = areg_t'(4);
    ready_percent = 100;
    flush_percent = 0;
    reset_percent = 0;
    head_limit = RENAME_WIDTH;
    head_trim = 1;
    occupancy_model = 0;
    measuring = 0;
    reset_remaining = 3;
    flush_request = 0;
    restore_due = 0;
    rst_n = 1'b0;
    flush = 1'b0;
    restore_valid = 1'b0;
    restore_bit1 = '0;
    restore_bit0 = '0;
    group_ready = 1'b0;
    group_placed = '0;
    head_valid = '0;
    head_uop = '0;
    sched_occupancy = '0;
    prev_reset = 1;
    prev_valid = 0;
    prev_ready = 0;
    prev_placed = 0;
    prev_flush = 0;
    pending = 0;
    reset_model();
    running = 1;
    $display("steer: seed %0d", seed);

    // Reset with traffic waiting, then pop in the first cycle after it
    $display("steer: reset and first access");
    wait_cycles(6);
    check(cover_first_after_reset == 1, "pop in the first cycle after reset");
    ready_percent = 70;

    // Every form and swap case
    $display("steer: forms and swaps");
    gen_mode = GEN_FORMS;
    wait_cycles(400);

    // Exact clusters with two fixed sources and in-group producers
    $display("steer: fixed-form chains");
    gen_mode = GEN_FIXED;
    wait_cycles(400);

    // Two sources in one subset under the reset mapping (x4 and x8 in subset 0)
    $display("steer: two sources in one subset");
    gen_mode  = GEN_RANDOM;
    home_bit1 = '0;
    home_bit0 = '0;
    for (int r = 1; r < ARCH_REGS; r++) begin
      cluster_t home;
      home = home_subset(r);
      home_bit1[r] = home[1];
      home_bit0[r] = home[0];
    end
    flush_to(home_bit1, home_bit0);
    clear_queue();
    push_uop(FORM_COMMUTE, 1'b1, areg_t'(4), 1'b1, areg_t'(8), areg_t'(0), 1'b0);
    push_uop(FORM_COMMUTE, 1'b1, areg_t'(7), 1'b1, areg_t'(3), areg_t'(0), 1'b0);
    push_uop(FORM_COMMUTE, 1'b1, areg_t'(9), 1'b1, areg_t'(9), areg_t'(0), 1'b0);
    push_uop(FORM_FIXED, 1'b1, areg_t'(12), 1'b1, areg_t'(16), areg_t'(0), 1'b0);
    wait_cycles(6);
    check(cover_same_subset >= 4, "shared-subset micro-ops checked");

    // Seven micro-ops with no source, then an AMO whose data part falls in the last slot
    $display("steer: data parts at the group cut");
    head_trim = 0;
    flush_to(home_bit1, home_bit0);
    clear_queue();
    for (int k = 0; k < RENAME_WIDTH - 1; k++) begin
      push_uop(FORM_NONE, 1'b0, '0, 1'b0, '0, areg_t'(0), 1'b0);
    end
    push_pair(areg_t'(4), areg_t'(8), areg_t'(5), 1'b0);
    wait_cycles(8);
    check(cover_cut_pair_last > 0, "data part in the last slot cut from the group");

    // Data parts in the middle slots, with address parts that would be the fifth of cluster 0
    gen_mode = GEN_PAIRS;
    wait_cycles(400);
    check(cover_cut_pair_early > 0 && cover_cut_pair_fifth > 0,
          "data parts cut in the middle slots, also before an address part that would be fifth");
    head_trim = 1;
    gen_mode  = GEN_RANDOM;

    // All 31 registers in one subset
    for (int s = 0; s < NUM_CLUSTERS; s++) begin
      $display("steer: all registers in subset %0d", s);
      gen_mode = GEN_NO_WRITE;
      flush_to(s[1] ? '1 : '0, s[0] ? '1 : '0);
      wait_cycles(60);
      for (int r = 1; r < ARCH_REGS; r++) begin
        check(model_subset[r] == cluster_t'(s), "register left the single subset");
      end
      gen_mode = GEN_RANDOM;
      wait_cycles(60);
    end

    // Backpressure with rename stalled for long stretches
    $display("steer: backpressure");
    ready_percent = 15;
    wait_cycles(400);
    ready_percent = 0;
    wait_cycles(20);

    // Flush with a group waiting, then restore
    $display("steer: flush and restore");
    flush_to(areg_mask_t'(rand_below(32'hffff_ffff)), areg_mask_t'(rand_below(32'hffff_ffff)));
    ready_percent = 70;
    flush_percent = 3;
    wait_cycles(600);
    flush_percent = 0;

    // Reset in mid-traffic
    $display("steer: reset in mid-traffic");
    reset_percent = 8;
    flush_percent = 1;
    wait_cycles(1500);
    reset_percent = 0;
    flush_percent = 0;
    ready_percent = 0;
    wait_cycles(3);
    reset_remaining = 2;
    ready_percent   = 70;
    wait_cycles(4);

    // Fewer head entries than a full group
    $display("steer: short heads");
    head_limit = 3;
    wait_cycles(200);
    head_limit = RENAME_WIDTH;

    // Unbalance degree
    $display("steer: unbalance measurement");
    measure(GEN_RANDOM, 200, "random");
    measure(GEN_KERNEL, 200, "addi/lui");

    // Coverage of the directed cases
    check(cover_form_swap[FORM_NONE][0] > 0 && cover_form_swap[FORM_FIXED][0] > 0,
          "noadic and fixed forms seen");
    check(cover_form_swap[FORM_ONE][0] > 0 && cover_form_swap[FORM_ONE][1] > 0,
          "one-source form seen with and without swap");
    check(cover_form_swap[FORM_COMMUTE][0] > 0 && cover_form_swap[FORM_COMMUTE][1] > 0,
          "commutative form seen with and without swap");
    check(cover_one_second[0] > 0 && cover_one_second[1] > 0,
          "one-source form with its source in rs2 seen with and without swap");
    check(cover_cut_ckpt > 0 && cover_cut_fifth > 0, "both cut reasons seen");
    check(cover_in_group > 0 && cover_same_subset > 0,
          "in-group producers and shared subsets seen");
    check(cover_hold > 0 && cover_flush_drop > 0 && cover_restore > 0 && cover_reset > 0,
          "hold, flush, restore and reset seen");
    check(cover_partial > 0, "partly placed group seen");
    check(cover_first_after_reset > 1, "pop in the first cycle after every reset seen");
    $display("steer: %0d groups held, %0d placed in part, %0d flushed, %0d restores, %0d resets",
             cover_hold, cover_partial, cover_flush_drop, cover_restore, cover_reset);
    $display("steer: cuts %0d at checkpoints, %0d at a fifth micro-op, %0d in-group sources",
             cover_cut_ckpt, cover_cut_fifth, cover_in_group);
    $display("steer: %0d AMO and SC kept whole, cuts before %0d data parts in the last slot and %0d in the middle slots, %0d of them before a fifth address part",
             cover_pair_kept, cover_cut_pair_last, cover_cut_pair_early, cover_cut_pair_fifth);
    $display("steer: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "steer: failures");
    $finish;
  end

endmodule
