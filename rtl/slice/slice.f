rtl/slice/ia_tag_array.sv
rtl/slice/ia_data_beat_enc.sv
rtl/slice/ia_data_beat_dec.sv
rtl/slice/ia_data_wbuf.sv
rtl/slice/ia_data_bout.sv
rtl/slice/ia_data_sched.sv
rtl/slice/ia_data_array.sv
rtl/slice/ia_pool_alloc.sv
rtl/slice/ia_pool_lanes.sv
rtl/slice/ia_pool_readers.sv
rtl/slice/ia_mem_wr.sv
rtl/slice/ia_pool_out.sv
rtl/slice/ia_pool_fill.sv
rtl/slice/ia_mem_if.sv
rtl/slice/ia_tracker.sv
rtl/slice/ia_miss_path.sv
rtl/slice/ia_part_repl.sv
rtl/slice/ia_stash_engine.sv
rtl/slice/ia_retry_queue.sv
rtl/slice/ia_slice_pipe_rsp.sv
rtl/slice/ia_slice_pipe_err.sv
rtl/slice/ia_dir_engine.sv
rtl/slice/ia_dir_hold.sv
rtl/slice/ia_dir_hdat.sv
rtl/slice/ia_slice_pipe_host.sv
rtl/slice/ia_slice_pipe_arb.sv
rtl/slice/ia_slice_pipe_look.sv
rtl/slice/ia_slice_pipe_maint.sv
rtl/slice/ia_slice_pipe_turn.sv
rtl/slice/ia_slice_pipe_dec.sv
rtl/slice/ia_slice_pipe_row.sv
rtl/slice/ia_maint_walk.sv
rtl/slice/ia_slice_pipe.sv
rtl/slice/ia_slice.sv
