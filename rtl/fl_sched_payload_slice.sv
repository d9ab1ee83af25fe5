// Scheduler payload slice

module fl_sched_payload_slice
  import fl_pkg::*;
#(
    parameter int SCHED_DEPTH = SCHED_DEPTH_DEFAULT,
    parameter int WRITE_PORTS = CLUSTER_GROUP_LIMIT,
    parameter int READ_PORTS = RESULTS_PER_CLUSTER,
    parameter int WIDTH = SCHED_FIELD_SLICE_W,
    parameter bit CLEAR = 1'b0,
    localparam int PORT_W = $clog2(WRITE_PORTS)
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic   [SCHED_DEPTH-1:0]                  i_write,
    input  logic   [SCHED_DEPTH-1:0][     PORT_W-1:0] i_write_port,
    input  logic   [WRITE_PORTS-1:0][      WIDTH-1:0] i_port_data,
    input  bmask_t                                    i_clear,
    output logic   [SCHED_DEPTH-1:0][      WIDTH-1:0] o_entry,
    input  logic   [ READ_PORTS-1:0][SCHED_DEPTH-1:0] i_read_grant,
    output logic   [ READ_PORTS-1:0][      WIDTH-1:0] o_read
);

  logic [SCHED_DEPTH-1:0][WIDTH-1:0] entry_r;
  logic [SCHED_DEPTH-1:0][WIDTH-1:0] entry_nxt;
  logic [      WIDTH-1:0]            keep;

  // Keep the branch bits that did not resolve
  if (CLEAR) begin : g_clear
    assign keep = ~i_clear;
  end else begin : g_keep
    assign keep = '1;
  end

  // Write new entries
  always_comb begin
    for (int i = 0; i < SCHED_DEPTH; i++) begin
      entry_nxt[i] = (i_write[i] ? i_port_data[i_write_port[i]] : entry_r[i]) & keep;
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
        o_read[p] = o_read[p] | (entry_r[i] & {WIDTH{i_read_grant[p][i]}});
      end
    end
  end

  // Check the width of a clearing slice
  if (CLEAR && WIDTH != SCHED_BMASK_W) begin : g_width_check
    $error("fl_sched_payload_slice: a clearing slice must be SCHED_BMASK_W bits wide");
  end

  // Check that no entry keeps a resolved branch
  if (CLEAR) begin : g_clear_check
    logic [SCHED_DEPTH-1:0][WIDTH-1:0] clear_every;
    assign clear_every = {SCHED_DEPTH{i_clear}};

    assert property (@(posedge clk) disable iff (!rst_n) (entry_r & $past(clear_every)) == '0)
    else $error("payload slice keeps a cleared branch bit");
  end

  // Check that an idle read returns zero
  for (genvar p = 0; p < READ_PORTS; p++) begin : g_read_check
    assert property (@(posedge clk) disable iff (!rst_n) i_read_grant[p] == '0 |-> o_read[p] == '0)
    else $error("payload slice read %0d returns data without a grant", p);
  end

endmodule
