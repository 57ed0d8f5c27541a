# Staging buffer unit test. Usage: make -f dv/unit/stage_buf/run.mk BUILD=<dir> run
BUILD ?= /tmp/okn-build
ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
OUT := $(BUILD)/unit/stage_buf
SEED ?= 7

SRCS := $(ROOT)/rtl/common/okn_pkg.sv \
	$(ROOT)/rtl/common/okn_ram_1p.sv \
	$(ROOT)/rtl/units/okn_stage_pool.sv \
	$(ROOT)/rtl/units/okn_stage_buf.sv \
	$(ROOT)/rtl/chk/okn_stage_buf_chk.sv \
	$(ROOT)/dv/unit/stage_buf/tb_stage_buf.sv

.PHONY: run build
run: build
	$(OUT)/Vtb_stage_buf +verilator+rand+reset+2 +verilator+seed+$(SEED)

build: $(OUT)/Vtb_stage_buf

$(OUT)/Vtb_stage_buf: $(SRCS)
	mkdir -p $(OUT)
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
		--x-initial unique --x-assign unique --top-module tb_stage_buf \
		-Mdir $(OUT)/obj -o $(OUT)/Vtb_stage_buf $(SRCS) >$(OUT)/build.log 2>&1 || \
		{ tail -n 30 $(OUT)/build.log; exit 1; }
