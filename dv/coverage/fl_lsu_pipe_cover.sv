// Load-store pipe cover points

module fl_lsu_pipe_cover
  import fl_pkg::*;
  import fl_lsu_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input lq_update_t o_lq_update
);

  // Compare the forwarded bytes with those the load reads
  logic forward_full;
  logic forward_partial;

  always_comb begin
    forward_full = o_lq_update.valid && !o_lq_update.footprint.split && o_lq_update.forward_lanes != '0 &&
        o_lq_update.forward_lanes == o_lq_update.footprint.lanes[0];
    forward_partial = o_lq_update.valid && !o_lq_update.footprint.split && o_lq_update.forward_lanes != '0 &&
        o_lq_update.forward_lanes != o_lq_update.footprint.lanes[0];
  end

  lsu_forward_full :
  cover property (@(posedge clk) disable iff (!rst_n) forward_full);

  lsu_forward_partial :
  cover property (@(posedge clk) disable iff (!rst_n) forward_partial);

endmodule

bind fl_lsu_pipe fl_lsu_pipe_cover u_pipe_cover (.*);
