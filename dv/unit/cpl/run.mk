# Completion unit test. Run from the repository root: make -f dv/unit/cpl/run.mk run

BUILD ?= build
OUT := $(BUILD)/unit/cpl
SEED ?= 11

VERILATOR_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	--x-initial unique --x-assign unique -O2 -j 4
PLUSARGS := +verilator+rand+reset+2 +verilator+seed+$(SEED)

SRC := rtl/common/okn_pkg.sv rtl/common/okn_fifo.sv rtl/common/okn_fifo_ram.sv \
	rtl/common/okn_ram_1r1w.sv rtl/units/okn_cpl_cq.sv rtl/units/okn_cpl.sv \
	rtl/units/okn_axi_wr_mux.sv rtl/chk/okn_cpl_chk.sv rtl/chk/okn_axi_wr_mux_chk.sv \
	dv/unit/cpl/tb_cpl.sv

.PHONY: run

run: $(OUT)/Vtb_cpl
	$(OUT)/Vtb_cpl $(PLUSARGS)

$(OUT)/Vtb_cpl: $(SRC)
	mkdir -p $(OUT)
	verilator $(VERILATOR_FLAGS) --top-module tb_cpl -Mdir $(OUT) -o Vtb_cpl $(SRC)
