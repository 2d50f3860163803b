rtl/pkg/ia_llc_pkg.sv
rtl/pkg/ia_host_pkg.sv
rtl/pkg/ia_slice_pkg.sv
rtl/slice/ia_dir_pkg.sv
rtl/fe/ia_fe_pkg.sv
rtl/common/ia_fifo.sv
rtl/common/ia_rr_arb.sv
rtl/common/ia_rst_sync.sv
rtl/common/ia_ram.sv
rtl/common/ia_secded_enc.sv
rtl/common/ia_secded_dec.sv
rtl/common/ia_err_gather.sv
rtl/cfg/ia_cfg_argmax.sv
rtl/cfg/ia_cfg_counters.sv
rtl/cfg/ia_cfg_errlog.sv
rtl/cfg/ia_cfg_maint.sv
rtl/cfg/ia_cfg.sv
rtl/fe/ia_fe_rob.sv
rtl/fe/ia_fe_rd.sv
rtl/fe/ia_fe_wr.sv
rtl/fe/ia_fe_port.sv
rtl/fe/ia_fe_xbar.sv
rtl/fe/ia_fe.sv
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
rtl/top/ia_host_store.sv
rtl/top/ia_host_credit.sv
rtl/top/ia_host_out.sv
rtl/top/ia_host_port.sv
rtl/top/ia_quota.sv
rtl/top/ia_llc_pnr_top.sv
