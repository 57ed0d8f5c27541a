// Bound assertion checkers, compiled after rtl/okn.f
rtl/chk/okn_axi_rd_mux_chk.sv
rtl/chk/okn_axi_wr_mux_chk.sv
rtl/chk/okn_bar_regs_chk.sv
rtl/chk/okn_cpl_chk.sv
rtl/chk/okn_ctrl_fsm_chk.sv
rtl/chk/okn_data_mover_chk.sv
rtl/chk/okn_fw_mailbox_chk.sv
rtl/chk/okn_gcra_chk.sv
rtl/chk/okn_intr_chk.sv
rtl/chk/okn_parse_chk.sv
rtl/chk/okn_prp_chk.sv
rtl/chk/okn_queue_arb_chk.sv
rtl/chk/okn_regulator_chk.sv
rtl/chk/okn_sqe_fetch_chk.sv
rtl/chk/okn_stage_buf_chk.sv
rtl/chk/okn_top_chk.sv
