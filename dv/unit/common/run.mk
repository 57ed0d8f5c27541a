# Shared FIFO test. Run from the repository root: make -f dv/unit/common/run.mk run

BUILD ?= build
OUT := $(BUILD)/unit/common
SEED ?= 3

SRC := rtl/common/okn_pkg.sv rtl/common/okn_ram_1r1w.sv rtl/common/okn_fifo.sv \
	rtl/common/okn_fifo_ram.sv dv/unit/common/tb_fifo_ram.sv

.PHONY: run

run: $(OUT)/Vtb_fifo_ram
	$(OUT)/Vtb_fifo_ram +verilator+rand+reset+2 +verilator+seed+$(SEED)

$(OUT)/Vtb_fifo_ram: $(SRC)
	mkdir -p $(OUT)
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --x-initial unique \
		--x-assign unique -O2 -j 4 --top-module tb_fifo_ram -Mdir $(OUT) -o Vtb_fifo_ram $(SRC)
