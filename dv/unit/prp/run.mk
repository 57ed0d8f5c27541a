BUILD ?= build
VERILATOR ?= verilator
UNIT_SIM_FLAGS ?= --binary --timing --assert -Wno-fatal --x-initial unique --x-assign unique -j 4

PRP_OUT := $(BUILD)/unit/prp
PRP_SRCS := rtl/common/okn_pkg.sv rtl/common/okn_ram_1r1w.sv rtl/common/okn_fifo.sv rtl/common/okn_fifo_ram.sv \
	rtl/units/okn_prp_cache.sv rtl/units/okn_prp_task.sv rtl/units/okn_prp.sv rtl/chk/okn_prp_chk.sv dv/unit/prp/tb_prp.sv

.PHONY: run prp_run prp_ahead_after_finish prp_tasks prp_window_once

run: prp_run prp_ahead_after_finish prp_tasks prp_window_once

prp_run:
	@mkdir -p $(PRP_OUT)
	@$(VERILATOR) $(UNIT_SIM_FLAGS) --top-module tb_prp -Mdir $(PRP_OUT)/obj -o tb_prp \
		$(PRP_SRCS) >$(PRP_OUT)/build.log 2>&1 || \
		{ tail -n 20 $(PRP_OUT)/build.log; echo "TEST FAIL prp: build failed"; exit 1; }
	@$(PRP_OUT)/obj/tb_prp +verilator+rand+reset+2 +verilator+seed+7

prp_ahead_after_finish: prp_run
	@$(PRP_OUT)/obj/tb_prp +verilator+rand+reset+2 +verilator+seed+7 +ahead_after_finish

prp_tasks: prp_run
	@$(PRP_OUT)/obj/tb_prp +verilator+rand+reset+2 +verilator+seed+7 +tasks

prp_window_once: prp_run
	@$(PRP_OUT)/obj/tb_prp +verilator+rand+reset+2 +verilator+seed+7 +window_once
