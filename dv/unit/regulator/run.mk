BUILD ?= build
VERILATOR ?= verilator
UNIT_SIM_FLAGS ?= --binary --timing --assert -Wno-fatal --x-initial unique --x-assign unique -j 4

REGULATOR_OUT := $(BUILD)/unit/regulator
REGULATOR_SRCS := rtl/common/okn_pkg.sv rtl/common/okn_ram_1r1w.sv rtl/units/okn_gcra.sv \
	rtl/units/okn_regulator_verdict.sv rtl/units/okn_regulator_pipe.sv \
	rtl/units/okn_regulator.sv rtl/chk/okn_gcra_chk.sv \
	rtl/chk/okn_regulator_chk.sv dv/unit/regulator/reg_admit_bfm.sv \
	dv/unit/regulator/reg_charge_bfm.sv dv/unit/regulator/tb_regulator.sv

.PHONY: run regulator_run

run: regulator_run

regulator_run:
	@mkdir -p $(REGULATOR_OUT)
	@$(VERILATOR) $(UNIT_SIM_FLAGS) --top-module tb_regulator -Mdir $(REGULATOR_OUT)/obj \
		-o tb_regulator $(REGULATOR_SRCS) >$(REGULATOR_OUT)/build.log 2>&1 || \
		{ tail -n 20 $(REGULATOR_OUT)/build.log; echo "TEST FAIL regulator: build failed"; exit 1; }
	@$(REGULATOR_OUT)/obj/tb_regulator +verilator+rand+reset+2 +verilator+seed+5
