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

  localparam int MASK_HIGH = SCHED_BMASK_LOW + SCHED_BMASK_W;
  localparam sched_payload_t MASK_PROBE = sched_payload_t'(
      SCHED_PAYLOAD_W'({SCHED_BMASK_W{1'b1}}) << SCHED_BMASK_LOW);

  logic   [WRITE_PORTS-1:0][SCHED_FIELDS_W-1:0] port_fields;
  bmask_t [WRITE_PORTS-1:0]                     port_bmask;
  logic   [SCHED_DEPTH-1:0][SCHED_FIELDS_W-1:0] entry_fields;
  bmask_t [SCHED_DEPTH-1:0]                     entry_bmask;
  logic   [ READ_PORTS-1:0][SCHED_FIELDS_W-1:0] read_fields;
  bmask_t [ READ_PORTS-1:0]                     read_bmask;

  // Split the written payloads around the branch mask
  for (genvar k = 0; k < WRITE_PORTS; k++) begin : g_write
    assign port_bmask[k] = i_port_payload[k].bmask;
    assign port_fields[k] = {
      i_port_payload[k][SCHED_PAYLOAD_W-1:MASK_HIGH], i_port_payload[k][SCHED_BMASK_LOW-1:0]
    };
  end

  // Hold the branch masks, the only bits that clear
  fl_sched_payload_slice #(
      .SCHED_DEPTH(SCHED_DEPTH),
      .WRITE_PORTS(WRITE_PORTS),
      .READ_PORTS (READ_PORTS),
      .WIDTH      (SCHED_BMASK_W),
      .CLEAR      (1'b1)
  ) u_bmask (
      .clk         (clk),
      .rst_n       (rst_n),
      .i_write     (i_write),
      .i_write_port(i_write_port),
      .i_port_data (port_bmask),
      .i_clear     (i_clear),
      .o_entry     (entry_bmask),
      .i_read_grant(i_read_grant),
      .o_read      (read_bmask)
  );

  // Hold the other fields in equal slices
  // Every slice is laid out alone and ignores the clear, so that the payload holds only connections.
  for (genvar s = 0; s < SCHED_FIELD_SLICES; s++) begin : g_slice
    localparam int LOW = s * SCHED_FIELD_SLICE_W;

    logic [WRITE_PORTS-1:0][SCHED_FIELD_SLICE_W-1:0] write_data;
    logic [SCHED_DEPTH-1:0][SCHED_FIELD_SLICE_W-1:0] entry;
    logic [ READ_PORTS-1:0][SCHED_FIELD_SLICE_W-1:0] read_data;

    for (genvar k = 0; k < WRITE_PORTS; k++) begin : g_write
      assign write_data[k] = port_fields[k][LOW+:SCHED_FIELD_SLICE_W];
    end

    fl_sched_payload_slice #(
        .SCHED_DEPTH(SCHED_DEPTH),
        .WRITE_PORTS(WRITE_PORTS),
        .READ_PORTS (READ_PORTS),
        .WIDTH      (SCHED_FIELD_SLICE_W),
        .CLEAR      (1'b0)
    ) u_slice (
        .clk         (clk),
        .rst_n       (rst_n),
        .i_write     (i_write),
        .i_write_port(i_write_port),
        .i_port_data (write_data),
        .i_clear     (i_clear),
        .o_entry     (entry),
        .i_read_grant(i_read_grant),
        .o_read      (read_data)
    );

    for (genvar i = 0; i < SCHED_DEPTH; i++) begin : g_entry
      assign entry_fields[i][LOW+:SCHED_FIELD_SLICE_W] = entry[i];
    end

    for (genvar p = 0; p < READ_PORTS; p++) begin : g_read
      assign read_fields[p][LOW+:SCHED_FIELD_SLICE_W] = read_data[p];
    end
  end

  // Join the fields and the branch mask again
  for (genvar i = 0; i < SCHED_DEPTH; i++) begin : g_entry
    assign o_entry[i] = {
      entry_fields[i][SCHED_FIELDS_W-1:SCHED_BMASK_LOW],
      entry_bmask[i],
      entry_fields[i][SCHED_BMASK_LOW-1:0]
    };
  end

  for (genvar p = 0; p < READ_PORTS; p++) begin : g_read
    assign o_read[p] = {
      read_fields[p][SCHED_FIELDS_W-1:SCHED_BMASK_LOW],
      read_bmask[p],
      read_fields[p][SCHED_BMASK_LOW-1:0]
    };
  end

  // Check the slice widths and the place of the branch mask
  if (SCHED_FIELDS_W % SCHED_FIELD_SLICES != 0) begin : g_width_check
    $error("fl_sched_payload: the fields do not split into SCHED_FIELD_SLICES equal slices");
  end

  if (MASK_PROBE.bmask != '1) begin : g_mask_check
    $error("fl_sched_payload: SCHED_BMASK_LOW does not place the branch mask");
  end

  // One entry per read
  for (genvar p = 0; p < READ_PORTS; p++) begin : g_read_check
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(i_read_grant[p]))
    else $error("payload read %0d granted to two entries", p);
  end

endmodule
