// Decode crack and compaction

module fl_decode_crack
  import fl_pkg::*;
#(
    localparam int PARTS = 2 * FETCH_WIDTH,
    localparam int PART_COUNT_W = $clog2(PARTS + 1)
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       i_bundle_valid,
    output logic                                       o_bundle_ready,
    input  logic [ FETCH_WIDTH-1:0][              1:0] i_part_valid,
    input  uop_t [ FETCH_WIDTH-1:0]                    i_uop,
    input  logic                                       i_room,
    output logic [PART_COUNT_W-1:0]                    o_write_count,
    output logic [       PARTS-1:0][UOP_DECODED_W-1:0] o_write_data,
    input  logic                                       i_flush
);

  localparam int HISTORY = (1 << DIST_W) - 1;
  localparam int CHAIN = HISTORY + PARTS;
  localparam int PART_W = $clog2(PARTS);
  localparam int SUM_LEVELS = $clog2(FETCH_WIDTH);
  localparam int SHIFT_STAGES = $clog2(PARTS);

  // Crack AMO and SC into a data part followed by an address part
  logic [PARTS-1:0] part_valid;
  uop_t [PARTS-1:0] part_uop;

  always_comb begin
    for (int s = 0; s < FETCH_WIDTH; s++) begin
      part_valid[2*s] = i_part_valid[s][0];
      part_valid[2*s+1] = i_part_valid[s][1];
      part_uop[2*s] = i_uop[s];
      part_uop[2*s+1] = i_uop[s];

      part_uop[2*s].cls = UC_STDATA;
      part_uop[2*s].op = OP_STDATA;
      part_uop[2*s].src1_valid = 1'b0;
      part_uop[2*s].src1 = '0;
      part_uop[2*s].rd_valid = 1'b0;
      part_uop[2*s].rd = '0;
      part_uop[2*s].last = 1'b0;
      part_uop[2*s].form = i_uop[s].src2_valid ? FORM_ONE : FORM_NONE;

      part_uop[2*s+1].src2_valid = 1'b0;
      part_uop[2*s+1].src2 = '0;
      part_uop[2*s+1].first = 1'b0;
      part_uop[2*s+1].form = i_uop[s].src1_valid ? FORM_ONE : FORM_NONE;

      // Keep the whole instruction in the first part when it does not crack
      if (!i_part_valid[s][1]) begin
        part_uop[2*s] = i_uop[s];
      end
    end
  end

  // Sum the parts of the slots ahead of each slot in a prefix tree
  logic [FETCH_WIDTH-1:0][PART_COUNT_W-1:0] slot_sum[SUM_LEVELS+1];
  logic [FETCH_WIDTH-1:0][PART_COUNT_W-1:0] slot_rank;
  logic [PART_COUNT_W-1:0] part_count;

  for (genvar s = 0; s < FETCH_WIDTH; s++) begin : g_slot_sum
    assign slot_sum[0][s] = PART_COUNT_W'(i_part_valid[s][0]) + PART_COUNT_W'(i_part_valid[s][1]);

    for (genvar level = 0; level < SUM_LEVELS; level++) begin : g_level
      if (s >= (1 << level)) begin : g_add
        assign slot_sum[level+1][s] = slot_sum[level][s] + slot_sum[level][s-(1<<level)];
      end else begin : g_keep
        assign slot_sum[level+1][s] = slot_sum[level][s];
      end
    end

    if (s == 0) begin : g_first
      assign slot_rank[s] = '0;
    end else begin : g_rest
      assign slot_rank[s] = slot_sum[SUM_LEVELS][s-1];
    end
  end

  assign part_count = slot_sum[SUM_LEVELS][FETCH_WIDTH-1];

  // Compact the valid parts to the front. Each part moves down by the
  // number of empty parts ahead of it, one bit of that gap per stage,
  // lowest bit first, so no two parts meet in any stage. The steering
  // and rename fields are cleared on the way in, so the network carries
  // only what decode fills.
  logic [PARTS-1:0] stage_valid[SHIFT_STAGES+1];
  logic [PARTS-1:0][PART_W-1:0] stage_gap[SHIFT_STAGES+1];
  uop_t [PARTS-1:0] stage_uop[SHIFT_STAGES+1];
  uop_t [PARTS-1:0] packed_uop;

  for (genvar c = 0; c < PARTS; c++) begin : g_part_gap
    assign stage_valid[0][c] = part_valid[c];
    assign stage_gap[0][c]   = PART_W'(c - c % 2) - PART_W'(slot_rank[c/2]);
    assign stage_uop[0][c]   = uop_decoded(part_uop[c]);
  end

  for (genvar stage = 0; stage < SHIFT_STAGES; stage++) begin : g_shift
    for (genvar lane = 0; lane < PARTS; lane++) begin : g_lane
      logic stay;
      logic move;

      assign stay = stage_valid[stage][lane] && !stage_gap[stage][lane][stage];

      if (lane + (1 << stage) < PARTS) begin : g_from_above
        assign move = stage_valid[stage][lane+(1<<stage)] &&
            stage_gap[stage][lane+(1<<stage)][stage];
        assign stage_gap[stage+1][lane] = move ? stage_gap[stage][lane+(1<<stage)] :
            stage_gap[stage][lane];
        assign stage_uop[stage+1][lane] = move ? stage_uop[stage][lane+(1<<stage)] :
            stage_uop[stage][lane];
      end else begin : g_top
        assign move = 1'b0;
        assign stage_gap[stage+1][lane] = stage_gap[stage][lane];
        assign stage_uop[stage+1][lane] = stage_uop[stage][lane];
      end

      assign stage_valid[stage+1][lane] = stay || move;
    end
  end

  assign packed_uop = stage_uop[SHIFT_STAGES];

  // Accept a bundle only when sixteen entries are free
  logic accept;
  logic [PART_COUNT_W-1:0] write_count;

  assign o_bundle_ready = rst_n && !i_flush && i_room;
  assign accept = i_bundle_valid && o_bundle_ready;
  assign write_count = accept ? part_count : '0;

  // Writers of the last micro-ops, history first, then this bundle
  logic  [HISTORY-1:0] history_valid_r;
  areg_t [HISTORY-1:0] history_rd_r;
  logic  [  CHAIN-1:0] chain_valid;
  areg_t [  CHAIN-1:0] chain_rd;

  always_comb begin
    for (int m = 0; m < HISTORY; m++) begin
      chain_valid[m] = history_valid_r[HISTORY-1-m];
      chain_rd[m] = history_rd_r[HISTORY-1-m];
    end
    for (int k = 0; k < PARTS; k++) begin
      chain_valid[HISTORY+k] = packed_uop[k].rd_valid;
      chain_rd[HISTORY+k] = packed_uop[k].rd;
    end
  end

  // Find the nearest older writer of each source
  uop_t [PARTS-1:0] write_uop;

  always_comb begin
    for (int k = 0; k < PARTS; k++) begin
      write_uop[k] = packed_uop[k];
      write_uop[k].src1_dist = '0;
      write_uop[k].src2_dist = '0;
      for (int d = HISTORY; d >= 1; d--) begin
        if (chain_valid[HISTORY+k-d] && chain_rd[HISTORY+k-d] == packed_uop[k].src1 &&
            packed_uop[k].src1_valid) begin
          write_uop[k].src1_dist = dist_t'(d);
        end
        if (chain_valid[HISTORY+k-d] && chain_rd[HISTORY+k-d] == packed_uop[k].src2 &&
            packed_uop[k].src2_valid) begin
          write_uop[k].src2_dist = dist_t'(d);
        end
      end
    end
  end

  // Shift the writers of this bundle into the history
  logic  [HISTORY-1:0] history_valid_nxt;
  areg_t [HISTORY-1:0] history_rd_nxt;

  always_comb begin
    for (int i = 0; i < HISTORY; i++) begin
      history_valid_nxt[i] = chain_valid[HISTORY-1-i+int'(write_count)];
      history_rd_nxt[i] = chain_rd[HISTORY-1-i+int'(write_count)];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || i_flush) begin
      history_valid_r <= '0;
    end else begin
      history_valid_r <= history_valid_nxt;
    end
  end

  always_ff @(posedge clk) begin
    history_rd_r <= history_rd_nxt;
  end

  // Send the fields that decode fills to the queue
  assign o_write_count = write_count;

  for (genvar k = 0; k < PARTS; k++) begin : g_write_data
    assign o_write_data[k] = write_uop[k][$bits(uop_t)-1-:UOP_DECODED_W];
  end

  // Handshake checks
  assert property (@(posedge clk) rst_n || !o_bundle_ready);
  assert property (@(posedge clk) !i_flush || !o_bundle_ready);
  assert property (@(posedge clk) disable iff (!rst_n) o_bundle_ready || write_count == '0);

  // Compaction and history checks
  assert property (@(posedge clk) disable iff (!rst_n) !$past(i_flush) || history_valid_r == '0);
  assert property (@(posedge clk) disable iff (!rst_n)
                   stage_valid[SHIFT_STAGES] == PARTS'((1 << part_count) - 1));

  for (genvar k = 0; k < PARTS; k++) begin : g_write_check
    logic canonical;
    assign canonical = uop_decoded(write_uop[k]) == write_uop[k];

    assert property (@(posedge clk) disable iff (!rst_n)
                     PART_COUNT_W'(k) >= write_count || canonical);
  end

endmodule
