# Completion unit tests. Run from the repository root: make -f dv/unit/cpl/run.mk run
# cpl runs at 9 queues and 64 tags; cpl_full repeats it at the release sizes.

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

.PHONY: run run_cpl run_cpl_full

run: run_cpl run_cpl_full

run_cpl: $(OUT)/cpl/Vtb_cpl
	$(OUT)/cpl/Vtb_cpl $(PLUSARGS)

run_cpl_full: $(OUT)/cpl_full/Vtb_cpl
	$(OUT)/cpl_full/Vtb_cpl $(PLUSARGS)

$(OUT)/cpl/Vtb_cpl: $(SRC)
	mkdir -p $(OUT)/cpl
	verilator $(VERILATOR_FLAGS) --top-module tb_cpl -Mdir $(OUT)/cpl -o Vtb_cpl $(SRC)

$(OUT)/cpl_full/Vtb_cpl: $(SRC)
	mkdir -p $(OUT)/cpl_full
	verilator $(VERILATOR_FLAGS) --top-module tb_cpl -Mdir $(OUT)/cpl_full -o Vtb_cpl \
		-GNUM_QUEUES=129 -GNUM_CMD_TAGS=1024 -GTEST_NAME='"cpl_full"' $(SRC)
