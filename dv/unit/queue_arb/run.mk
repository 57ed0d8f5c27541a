QUEUE_ARB_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
QUEUE_ARB_ROOT := $(abspath $(QUEUE_ARB_DIR)/../../..)
QUEUE_ARB_BUILD ?= $(QUEUE_ARB_ROOT)/build/unit/queue_arb
QUEUE_ARB_SEED ?= 1

QUEUE_ARB_SOURCES := \
	$(QUEUE_ARB_ROOT)/rtl/common/okn_pkg.sv \
	$(QUEUE_ARB_ROOT)/rtl/common/okn_fifo.sv \
	$(QUEUE_ARB_ROOT)/rtl/units/okn_arb_pick.sv \
	$(QUEUE_ARB_ROOT)/rtl/units/okn_queue_state.sv \
	$(QUEUE_ARB_ROOT)/rtl/units/okn_queue_arb.sv \
	$(QUEUE_ARB_ROOT)/rtl/chk/okn_queue_arb_chk.sv \
	$(QUEUE_ARB_ROOT)/dv/unit/queue_arb/tb_okn_queue_arb.sv

.PHONY: test-queue-arb

$(QUEUE_ARB_BUILD)/Vtb_okn_queue_arb: $(QUEUE_ARB_SOURCES)
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
		--x-initial unique --x-assign unique \
		--top-module tb_okn_queue_arb -Mdir $(QUEUE_ARB_BUILD) \
		-CFLAGS -O1 $(QUEUE_ARB_SOURCES)

test-queue-arb: $(QUEUE_ARB_BUILD)/Vtb_okn_queue_arb
	$(QUEUE_ARB_BUILD)/Vtb_okn_queue_arb +verilator+rand+reset+2 \
		+verilator+seed+$(QUEUE_ARB_SEED) | tee $(QUEUE_ARB_BUILD)/test.log
	grep -q "^TEST PASS queue_arb" $(QUEUE_ARB_BUILD)/test.log
