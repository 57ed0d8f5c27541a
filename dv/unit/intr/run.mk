# Interrupt unit test. Run from the repository root: make -f dv/unit/intr/run.mk run

BUILD ?= build
OUT := $(BUILD)/unit/intr
SEED ?= 5

VERILATOR_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	--x-initial unique --x-assign unique -O2 -j 4
PLUSARGS := +verilator+rand+reset+2 +verilator+seed+$(SEED)

SRC := rtl/common/okn_pkg.sv rtl/common/okn_fifo.sv rtl/common/okn_fifo_ram.sv \
	rtl/common/okn_ram_1r1w.sv rtl/units/okn_intr.sv rtl/units/okn_axi_wr_mux.sv \
	rtl/chk/okn_intr_chk.sv rtl/chk/okn_axi_wr_mux_chk.sv dv/unit/intr/tb_intr.sv

.PHONY: run

run: $(OUT)/Vtb_intr
	$(OUT)/Vtb_intr $(PLUSARGS)

$(OUT)/Vtb_intr: $(SRC)
	mkdir -p $(OUT)
	verilator $(VERILATOR_FLAGS) --top-module tb_intr -Mdir $(OUT) -o Vtb_intr $(SRC)
