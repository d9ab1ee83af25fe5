// Unit testbench helpers

package fl_unit_pkg;
  import fl_pkg::*;

  // One branch event per cycle, as the unit testbenches draw them
  typedef struct packed {
    logic valid;
    logic kill;
    ckpt_id_t id;
  } branch_event_t;

  // Turn an event into the broadcast that the units take
  function automatic branch_bcast_t branch_event_bcast(branch_event_t event_in,
                                                       rob_id_t rob_id = '0);
    branch_bcast_t bcast;
    bcast = '0;
    if (event_in.valid && !event_in.kill) begin
      bcast.clear[event_in.id] = 1'b1;
    end
    bcast.kill = event_in.valid && event_in.kill;
    bcast.kill_id = event_in.id;
    bcast.rob_id = rob_id;
    return bcast;
  endfunction

endpackage
