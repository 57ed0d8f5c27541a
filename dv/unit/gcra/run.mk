BUILD ?= build
VERILATOR ?= verilator
UNIT_SIM_FLAGS ?= --binary --timing --assert -Wno-fatal --x-initial unique --x-assign unique -j 4

GCRA_OUT := $(BUILD)/unit/gcra
GCRA_SRCS := rtl/common/okn_pkg.sv rtl/units/okn_gcra.sv rtl/chk/okn_gcra_chk.sv \
	dv/unit/gcra/tb_gcra.sv

.PHONY: run gcra_run

run: gcra_run

gcra_run:
	@mkdir -p $(GCRA_OUT)
	@$(VERILATOR) $(UNIT_SIM_FLAGS) --top-module tb_gcra -Mdir $(GCRA_OUT)/obj -o tb_gcra \
		$(GCRA_SRCS) >$(GCRA_OUT)/build.log 2>&1 || \
		{ tail -n 20 $(GCRA_OUT)/build.log; echo "TEST FAIL gcra: build failed"; exit 1; }
	@$(GCRA_OUT)/obj/tb_gcra +verilator+rand+reset+2 +verilator+seed+11
