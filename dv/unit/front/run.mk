BUILD ?= build
VERILATOR ?= verilator
UNIT_SIM_FLAGS ?= --binary --timing --assert -Wno-fatal --x-initial unique --x-assign unique -j 4

FRONT_OUT := $(BUILD)/unit/front
FRONT_COMMON := rtl/common/okn_pkg.sv rtl/common/okn_fifo.sv rtl/common/okn_ram_1r1w.sv \
	rtl/common/okn_fifo_ram.sv
FRONT_INC := -Idv/unit/front

BAR_REGS_SRCS := $(FRONT_COMMON) rtl/units/okn_bar_regs.sv rtl/chk/okn_bar_regs_chk.sv \
	dv/unit/front/tb_bar_regs.sv
CTRL_FSM_SRCS := $(FRONT_COMMON) rtl/units/okn_ctrl_fsm.sv rtl/chk/okn_ctrl_fsm_chk.sv \
	dv/unit/front/tb_ctrl_fsm.sv
FW_MAILBOX_SRCS := $(FRONT_COMMON) rtl/units/okn_event_fifo.sv rtl/units/okn_fw_task.sv rtl/units/okn_fw_mailbox.sv \
	rtl/chk/okn_fw_mailbox_chk.sv dv/unit/front/tb_fw_mailbox.sv

.PHONY: run bar_regs_run ctrl_fsm_run fw_mailbox_run

run: bar_regs_run ctrl_fsm_run fw_mailbox_run

# build and run one testbench: $(1) name, $(2) sources, $(3) seed
define front_test
	@mkdir -p $(FRONT_OUT)/$(1)
	@$(VERILATOR) $(UNIT_SIM_FLAGS) $(FRONT_INC) --top-module tb_$(1) -Mdir $(FRONT_OUT)/$(1)/obj \
		-o tb_$(1) $(2) >$(FRONT_OUT)/$(1)/build.log 2>&1 || \
		{ tail -n 20 $(FRONT_OUT)/$(1)/build.log; echo "TEST FAIL $(1): build failed"; exit 1; }
	@$(FRONT_OUT)/$(1)/obj/tb_$(1) +verilator+rand+reset+2 +verilator+seed+$(3)
endef

bar_regs_run:
	$(call front_test,bar_regs,$(BAR_REGS_SRCS),21)

ctrl_fsm_run:
	$(call front_test,ctrl_fsm,$(CTRL_FSM_SRCS),22)

fw_mailbox_run:
	$(call front_test,fw_mailbox,$(FW_MAILBOX_SRCS),23)
