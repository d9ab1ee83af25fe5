// Checkpoint PC table

module fl_pc_table
  import fl_pkg::*;
#(
    parameter int NUM_CHECKPOINTS = NUM_CHECKPOINTS_DEFAULT
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         i_dispatch_valid,
    input  logic      [RENAME_WIDTH-1:0] i_dispatch_slot_valid,
    input  uop_t      [RENAME_WIDTH-1:0] i_dispatch_uop,
    input  ckpt_id_t  [NUM_CLUSTERS-1:0] i_read_index,
    output pc_entry_t [NUM_CLUSTERS-1:0] o_read_entry
);

  logic      [   RENAME_WIDTH-1:0] slot_write;
  logic                            write_valid;
  ckpt_id_t                        write_index;
  pc_entry_t                       write_entry;
  pc_entry_t [NUM_CHECKPOINTS-1:0] entry_r;

  // Find the group's checkpoint owner
  always_comb begin
    write_index = '0;
    write_entry = '0;
    for (int s = 0; s < RENAME_WIDTH; s++) begin
      slot_write[s] = i_dispatch_valid && i_dispatch_slot_valid[s] && i_dispatch_uop[s].needs_ckpt;
      write_index = write_index | ({CKPT_W{slot_write[s]}} & i_dispatch_uop[s].ckpt);
      write_entry.pc = write_entry.pc | ({XLEN{slot_write[s]}} & i_dispatch_uop[s].pc);
      write_entry.pred_npc = write_entry.pred_npc |
          ({XLEN{slot_write[s]}} & i_dispatch_uop[s].pred_npc);
      write_entry.compressed = write_entry.compressed ||
          (slot_write[s] && i_dispatch_uop[s].compressed);
    end
    write_valid = |slot_write;
  end

  // Write the entry in DS
  // A group killed in DS still writes, because its checkpoint was allocated after the killing
  // branch and no live micro-op names it.
  always_ff @(posedge clk) begin
    for (int k = 0; k < NUM_CHECKPOINTS; k++) begin
      if (write_valid && write_index == CKPT_W'(k)) begin
        entry_r[k] <= write_entry;
      end
    end
  end

  // Read one entry per cluster in RR
  always_comb begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      o_read_entry[c] = '0;
      for (int k = 0; k < NUM_CHECKPOINTS; k++) begin
        if (i_read_index[c] == CKPT_W'(k)) begin
          o_read_entry[c] = entry_r[k];
        end
      end
    end
  end

  // One checkpoint per group
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(slot_write))
  else $error("more than one checkpoint written in a group");
  assert property (@(posedge clk) disable iff (!rst_n)
      !write_valid || int'(write_index) < NUM_CHECKPOINTS)
  else $error("PC table write to checkpoint %0d out of range", write_index);

endmodule
