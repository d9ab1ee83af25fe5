# Fleecy-OoO shipped build, package first
rtl/fl_pkg.sv
rtl/fl_lsu_pkg.sv
rtl/fl_ram_1r1w.sv
rtl/fl_clock_gate.sv
rtl/fl_decoder.sv
rtl/fl_decode_queue.sv
rtl/fl_decode_crack.sv
rtl/fl_decode.sv
rtl/fl_steer_bias.sv
rtl/fl_steer.sv
rtl/fl_freelist.sv
rtl/fl_map_table.sv
rtl/fl_busy_table.sv
rtl/fl_rename_group.sv
rtl/fl_rename.sv
rtl/fl_ckpt.sv
rtl/fl_recover.sv
rtl/fl_rob_status.sv
rtl/fl_rob_payload.sv
rtl/fl_rob_dispatch.sv
rtl/fl_rob_exception.sv
rtl/fl_rob_commit.sv
rtl/fl_rob_pointers.sv
rtl/fl_rob.sv
rtl/fl_csr.sv
rtl/fl_wakeup.sv
rtl/fl_sched_select.sv
rtl/fl_sched_payload_slice.sv
rtl/fl_sched_payload.sv
rtl/fl_sched_dispatch.sv
rtl/fl_sched_state.sv
rtl/fl_sched.sv
rtl/fl_regfile_slice.sv
rtl/fl_regfile_copy.sv
rtl/fl_regfile_subset.sv
rtl/fl_alu.sv
rtl/fl_bru.sv
rtl/fl_bypass.sv
rtl/fl_pc_table.sv
rtl/fl_cluster.sv
rtl/fl_mul.sv
rtl/fl_div.sv
rtl/fl_muldiv_route.sv
rtl/fl_muldiv.sv
rtl/fl_lsu_ring.sv
rtl/fl_lq_order_slice.sv
rtl/fl_lq_order_mark.sv
rtl/fl_lq_order.sv
rtl/fl_lq_fields.sv
rtl/fl_lq_address.sv
rtl/fl_lq_status.sv
rtl/fl_lq_pick.sv
rtl/fl_lq_keys.sv
rtl/fl_lq_arrival.sv
rtl/fl_lq_resend.sv
rtl/fl_lq_side.sv
rtl/fl_lq.sv
rtl/fl_sq_search.sv
rtl/fl_sq_window.sv
rtl/fl_sq_data.sv
rtl/fl_sq_address.sv
rtl/fl_sq_footprint.sv
rtl/fl_sq_fields.sv
rtl/fl_sq_drain.sv
rtl/fl_sq_retry.sv
rtl/fl_sq_control.sv
rtl/fl_sq.sv
rtl/fl_lsu_tags.sv
rtl/fl_lsu_feed.sv
rtl/fl_lsu_atomic.sv
rtl/fl_lsu_lanes.sv
rtl/fl_lsu_pipe.sv
rtl/fl_lsu_result.sv
rtl/fl_lsu_complete.sv
rtl/fl_lsu_writeback.sv
rtl/fl_lsu.sv
rtl/fl_backend.sv
