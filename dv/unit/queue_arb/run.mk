# Queue arbitration unit test. Run from the repository root: make -f dv/unit/queue_arb/run.mk run

BUILD ?= build
OUT := $(BUILD)/unit/queue_arb
SEED ?= 1

SRC := rtl/common/okn_pkg.sv rtl/common/okn_fifo.sv rtl/units/okn_arb_pick.sv \
	rtl/units/okn_queue_state.sv rtl/units/okn_queue_arb.sv rtl/chk/okn_queue_arb_chk.sv \
	dv/unit/queue_arb/tb_okn_queue_arb.sv

.PHONY: run

run: $(OUT)/Vtb_okn_queue_arb
	$(OUT)/Vtb_okn_queue_arb +verilator+rand+reset+2 +verilator+seed+$(SEED)

$(OUT)/Vtb_okn_queue_arb: $(SRC)
	mkdir -p $(OUT)
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --x-initial unique \
		--x-assign unique --top-module tb_okn_queue_arb -Mdir $(OUT) -o Vtb_okn_queue_arb \
		-CFLAGS -O1 $(SRC)
