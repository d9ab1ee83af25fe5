// Scheduler payload

module fl_sched_payload
  import fl_pkg::*;
#(
    parameter int SCHED_DEPTH = SCHED_DEPTH_DEFAULT,
    parameter int WRITE_PORTS = CLUSTER_GROUP_LIMIT,
    parameter int READ_PORTS  = RESULTS_PER_CLUSTER,
    parameter int PORT_W      = $clog2(WRITE_PORTS)
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic           [SCHED_DEPTH-1:0]                  i_write,
    input  logic           [SCHED_DEPTH-1:0][     PORT_W-1:0] i_write_port,
    input  sched_payload_t [WRITE_PORTS-1:0]                  i_port_payload,
    input  bmask_t                                            i_clear,
    output sched_payload_t [SCHED_DEPTH-1:0]                  o_entry,
    input  logic           [ READ_PORTS-1:0][SCHED_DEPTH-1:0] i_read_grant,
    output sched_payload_t [ READ_PORTS-1:0]                  o_read
);

  sched_payload_t [SCHED_DEPTH-1:0] entry_r;
  sched_payload_t [SCHED_DEPTH-1:0] entry_nxt;

  // Write new entries and clear resolved branches
  always_comb begin
    for (int i = 0; i < SCHED_DEPTH; i++) begin
      entry_nxt[i] = i_write[i] ? i_port_payload[i_write_port[i]] : entry_r[i];
      entry_nxt[i].bmask = entry_nxt[i].bmask & ~i_clear;
    end
  end

  // Entries are meaningful only while valid in the scheduler
  always_ff @(posedge clk) begin
    entry_r <= entry_nxt;
  end

  assign o_entry = entry_r;

  // Read the granted entries in RR
  always_comb begin
    for (int p = 0; p < READ_PORTS; p++) begin
      o_read[p] = '0;
      for (int i = 0; i < SCHED_DEPTH; i++) begin
        o_read[p] = o_read[p] | (entry_r[i] & {$bits(sched_payload_t) {i_read_grant[p][i]}});
      end
    end
  end

  // One entry per read
  for (genvar p = 0; p < READ_PORTS; p++) begin : g_read_check
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(i_read_grant[p]))
    else $error("payload read %0d granted to two entries", p);
  end

endmodule
