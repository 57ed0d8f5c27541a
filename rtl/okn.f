// Oakham-NVMe synthesizable RTL, package first
rtl/common/okn_pkg.sv
rtl/common/okn_reset_sync.sv
rtl/common/okn_ram_1p.sv
rtl/common/okn_ram_1r1w.sv
rtl/common/okn_fifo.sv
rtl/common/okn_fifo_head.sv
rtl/common/okn_fifo_ram.sv
rtl/units/okn_mbx_pkg.sv
rtl/units/okn_arb_pick.sv
rtl/units/okn_axi_rd_mux.sv
rtl/units/okn_axi_wr_mux.sv
rtl/units/okn_bar_regs.sv
rtl/units/okn_cmd_tag_free_list.sv
rtl/units/okn_cpl.sv
rtl/units/okn_cpl_cq.sv
rtl/units/okn_ctrl_fsm.sv
rtl/units/okn_data_mover.sv
rtl/units/okn_dm_land.sv
rtl/units/okn_dm_to_dev.sv
rtl/units/okn_dm_to_host.sv
rtl/units/okn_dm_write_post.sv
rtl/units/okn_dm_write_sched.sv
rtl/units/okn_event_fifo.sv
rtl/units/okn_fetch_queue_list.sv
rtl/units/okn_fw_mailbox.sv
rtl/units/okn_fw_task.sv
rtl/units/okn_mbx_config.sv
rtl/units/okn_mbx_read.sv
rtl/units/okn_mbx_slot_window.sv
rtl/units/okn_mbx_write.sv
rtl/units/okn_gcra.sv
rtl/units/okn_intr.sv
rtl/units/okn_parse.sv
rtl/units/okn_parse_ftl_queue.sv
rtl/units/okn_prp.sv
rtl/units/okn_prp_cache.sv
rtl/units/okn_prp_task.sv
rtl/units/okn_queue_arb_count.sv
rtl/units/okn_queue_arb.sv
rtl/units/okn_queue_state_ram.sv
rtl/units/okn_queue_doorbell.sv
rtl/units/okn_queue_state.sv
rtl/units/okn_regulator.sv
rtl/units/okn_regulator_pipe.sv
rtl/units/okn_regulator_verdict.sv
rtl/units/okn_sqe_fetch.sv
rtl/units/okn_stage_buf.sv
rtl/units/okn_stage_pool.sv
rtl/okn_top.sv
