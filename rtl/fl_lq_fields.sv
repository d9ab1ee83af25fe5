// Load queue dispatch fields

module fl_lq_fields
  import fl_pkg::*;
  import fl_lsu_pkg::*;
#(
    parameter  int DEPTH = LQ_DEPTH_DEFAULT,
    localparam int IDX_W = LSQ_IDX_W
) (
    input logic clk,
    input logic rst_n,

    // Fields from DS
    input logic                    i_dispatch_valid,
    input logic [RENAME_WIDTH-1:0] i_dispatch_slot_valid,
    input uop_t [RENAME_WIDTH-1:0] i_dispatch_uop,

    // LR entries written in this cycle, and every entry's class and target
    output logic     [DEPTH-1:0] o_lr_written,
    output logic     [DEPTH-1:0] o_lr,
    output cluster_t [DEPTH-1:0] o_subset,

    // Entries whose micro-op is at the ROB head
    input  rob_id_t             i_rob_head,
    output logic    [DEPTH-1:0] o_head_match,

    // Entry searched again
    input  logic       [IDX_W-1:0] i_retry_index,
    output lq_fields_t             o_retry,

    // Entry whose request is sent again
    input  logic       [IDX_W-1:0] i_resend_index,
    output load_dest_t             o_resend,

    // Entry whose replay mark or fault is sent on the side port
    input  logic    [IDX_W-1:0] i_side_index,
    output rob_id_t             o_side_rob_id
);

  // Loads of one dispatch group hold consecutive entries, so with a depth that is a multiple
  // of the width each bank of entries (index modulo the width) takes at most one of them.
  localparam bit BANKED = (DEPTH % RENAME_WIDTH) == 0;
  localparam int BANKS = RENAME_WIDTH;
  localparam int BANK_W = $clog2(BANKS);

  lq_fields_t [DEPTH-1:0] fields_r;
  logic [DEPTH-1:0] write_entry;
  lq_fields_t [DEPTH-1:0] write_fields;

  // Collect each slot's fields
  logic [RENAME_WIDTH-1:0] slot_load;
  lq_fields_t [RENAME_WIDTH-1:0] slot_fields;

  always_comb begin
    for (int s = 0; s < RENAME_WIDTH; s++) begin
      slot_load[s] = i_dispatch_valid && i_dispatch_slot_valid[s] &&
          (i_dispatch_uop[s].cls inside {UC_LOAD, UC_LR});
      slot_fields[s].dest.rob_id = i_dispatch_uop[s].rob_id;
      slot_fields[s].dest.rd_valid = i_dispatch_uop[s].rd_valid;
      slot_fields[s].dest.prd = i_dispatch_uop[s].prd;
      slot_fields[s].dest.size = i_dispatch_uop[s].mem_size;
      slot_fields[s].dest.is_unsigned = i_dispatch_uop[s].mem_unsigned;
      slot_fields[s].lr = i_dispatch_uop[s].cls == UC_LR;
      slot_fields[s].bound = i_dispatch_uop[s].sq_id;
    end
  end

  if (BANKED) begin : g_banked
    logic [BANKS-1:0] bank_valid;
    logic [BANKS-1:0][IDX_W-1:0] bank_index;
    lq_fields_t [BANKS-1:0] bank_fields;

    // Steer each load to its bank
    always_comb begin
      for (int b = 0; b < BANKS; b++) begin
        bank_valid[b]  = 1'b0;
        bank_index[b]  = '0;
        bank_fields[b] = '0;
        for (int s = 0; s < RENAME_WIDTH; s++) begin
          if (slot_load[s] && (i_dispatch_uop[s].lq_id.index[BANK_W-1:0] == BANK_W'(b))) begin
            bank_valid[b] = 1'b1;
            bank_index[b] |= i_dispatch_uop[s].lq_id.index;
            bank_fields[b] |= slot_fields[s];
          end
        end
      end
    end

    // Write the entry of each bank
    always_comb begin
      for (int e = 0; e < DEPTH; e++) begin
        write_entry[e]  = bank_valid[e%BANKS] && (bank_index[e%BANKS] == IDX_W'(e));
        write_fields[e] = bank_fields[e%BANKS];
      end
    end

    // Check that no bank takes two loads
    for (genvar b = 0; b < BANKS; b++) begin : g_bank_check
      logic [RENAME_WIDTH-1:0] bank_slots;

      always_comb begin
        for (int s = 0; s < RENAME_WIDTH; s++) begin
          bank_slots[s] = slot_load[s] && (i_dispatch_uop[s].lq_id.index[BANK_W-1:0] == BANK_W'(b));
        end
      end

      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bank_slots))
      else $error("lq fields: two loads of one group write bank %0d", b);
    end

  end else begin : g_any_slot

    // Pick the slot that writes each entry
    always_comb begin
      for (int e = 0; e < DEPTH; e++) begin
        write_entry[e]  = 1'b0;
        write_fields[e] = '0;
        for (int s = 0; s < RENAME_WIDTH; s++) begin
          if (slot_load[s] && (i_dispatch_uop[s].lq_id.index == IDX_W'(e))) begin
            write_entry[e] = 1'b1;
            write_fields[e] |= slot_fields[s];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < DEPTH; e++) begin
      if (write_entry[e]) begin
        fields_r[e] <= write_fields[e];
      end
    end
  end

  // Give every entry's class, target and head match
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      o_lr_written[e] = write_entry[e] && write_fields[e].lr;
      o_lr[e] = fields_r[e].lr;
      o_subset[e] = fields_r[e].dest.prd.subset;
      o_head_match[e] = fields_r[e].dest.rob_id == i_rob_head;
    end
  end

  // Read the picked entries
  always_comb begin
    o_retry = fields_r[i_retry_index];
    o_resend = fields_r[i_resend_index].dest;
    o_side_rob_id = fields_r[i_side_index].dest.rob_id;
  end

  // Check that no two loads of a group write one entry
  for (genvar s = 0; s < RENAME_WIDTH; s++) begin : g_write_check
    for (genvar t = s + 1; t < RENAME_WIDTH; t++) begin : g_pair
      assert property (@(posedge clk) disable iff (!rst_n) !(slot_load[s] && slot_load[t] &&
          (i_dispatch_uop[s].lq_id.index == i_dispatch_uop[t].lq_id.index)))
      else
        $error("lq fields: slots %0d and %0d write entry %0d", s, t, i_dispatch_uop[s].lq_id.index);
    end
  end

endmodule
