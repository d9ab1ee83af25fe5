// Speculative and retirement map tables

module fl_map_table
  import fl_pkg::*;
#(
    localparam int SOURCE_READS = 2 * RENAME_WIDTH
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  areg_t       [SOURCE_READS-1:0] i_source_areg,
    output preg_t       [SOURCE_READS-1:0] o_source_preg,
    input  areg_t       [RENAME_WIDTH-1:0] i_dest_areg,
    output preg_t       [RENAME_WIDTH-1:0] o_dest_preg,
    input  logic        [RENAME_WIDTH-1:0] i_write_valid,
    input  areg_t       [RENAME_WIDTH-1:0] i_write_areg,
    input  preg_t       [RENAME_WIDTH-1:0] i_write_preg,
    input  commit_reg_t [COMMIT_WIDTH-1:0] i_commit,
    input  logic                           i_flush,
    input  logic                           i_restore_valid,
    input  preg_t       [   ARCH_REGS-1:1] i_restore_map,
    output preg_t       [   ARCH_REGS-1:1] o_map,
    output preg_t       [   ARCH_REGS-1:0] o_map_next,
    output preg_t       [   ARCH_REGS-1:0] o_retired_map
);

  preg_t map_r[1:ARCH_REGS-1];
  preg_t retired_r[1:ARCH_REGS-1];
  preg_t [ARCH_REGS-1:0] map_view;
  preg_t [ARCH_REGS-1:0] retired_view;
  preg_t [ARCH_REGS-1:0] next_view;

  assign map_view[0] = '0;
  assign retired_view[0] = '0;
  assign next_view[0] = '0;

  for (genvar a = 1; a < ARCH_REGS; a++) begin : g_entry
    preg_t retired_nxt;
    preg_t map_nxt;

    // Apply the commits, youngest last
    always_comb begin
      retired_nxt = retired_r[a];
      for (int i = 0; i < COMMIT_WIDTH; i++) begin
        if (i_commit[i].valid && i_commit[i].rd_valid && (i_commit[i].rd == areg_t'(a))) begin
          retired_nxt = i_commit[i].prd;
        end
      end
    end

    // Apply the group's writes, youngest last
    always_comb begin
      map_nxt = map_r[a];
      for (int s = 0; s < RENAME_WIDTH; s++) begin
        if (i_write_valid[s] && (i_write_areg[s] == areg_t'(a))) begin
          map_nxt = i_write_preg[s];
        end
      end
      if (i_flush) begin
        map_nxt = retired_nxt;
      end else if (i_restore_valid) begin
        map_nxt = i_restore_map[a];
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        map_r[a] <= reset_preg(areg_t'(a));
        retired_r[a] <= reset_preg(areg_t'(a));
      end else begin
        map_r[a] <= map_nxt;
        retired_r[a] <= retired_nxt;
      end
    end

    assign map_view[a] = map_r[a];
    assign retired_view[a] = retired_r[a];
    assign next_view[a] = map_nxt;
  end

  // Read the sources and old destinations
  always_comb begin
    for (int r = 0; r < SOURCE_READS; r++) begin
      o_source_preg[r] = map_view[i_source_areg[r]];
    end
    for (int s = 0; s < RENAME_WIDTH; s++) begin
      o_dest_preg[s] = map_view[i_dest_areg[s]];
    end
  end

  assign o_map = map_view[ARCH_REGS-1:1];
  assign o_map_next = next_view;
  assign o_retired_map = retired_view;

  // Assertion support: the retired mapping that each commit replaces
  preg_t [COMMIT_WIDTH-1:0] commit_previous;

  always_comb begin
    for (int i = 0; i < COMMIT_WIDTH; i++) begin
      commit_previous[i] = retired_view[i_commit[i].rd];
      for (int j = 0; j < i; j++) begin
        if (i_commit[j].valid && i_commit[j].rd_valid && (i_commit[j].rd == i_commit[i].rd)) begin
          commit_previous[i] = i_commit[j].prd;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      !(i_flush || i_restore_valid) || (i_write_valid == '0))
  else $error("fl_map_table: group written in a restore cycle");

  for (genvar s = 0; s < RENAME_WIDTH; s++) begin : g_write_check
    assert property (@(posedge clk) disable iff (!rst_n)
        !i_write_valid[s] || (i_write_areg[s] != '0))
    else $error("fl_map_table: write to x0 in slot %0d", s);
  end

  for (genvar i = 0; i < COMMIT_WIDTH; i++) begin : g_commit_check
    assert property (@(posedge clk) disable iff (!rst_n)
        !(i_commit[i].valid && i_commit[i].rd_valid) || (i_commit[i].rd != '0))
    else $error("fl_map_table: commit to x0 in slot %0d", i);

    assert property (@(posedge clk) disable iff (!rst_n)
        !(i_commit[i].valid && i_commit[i].rd_valid) || (i_commit[i].old_prd == commit_previous[i]))
    else
      $error(
          "fl_map_table: commit slot %0d releases a register that is not the retired mapping", i
      );
  end

endmodule
