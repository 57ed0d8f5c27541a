# Data mover unit test. Usage: make -f dv/unit/data_mover/run.mk BUILD=<dir> run
BUILD ?= /tmp/okn-build
ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
OUT := $(BUILD)/unit/data_mover
SEED ?= 11
SCENARIO ?=

SRCS := $(ROOT)/rtl/common/okn_pkg.sv \
	$(ROOT)/rtl/common/okn_ram_1p.sv \
	$(ROOT)/rtl/common/okn_ram_1r1w.sv \
	$(ROOT)/rtl/common/okn_fifo.sv \
	$(ROOT)/rtl/common/okn_fifo_head.sv \
	$(ROOT)/rtl/units/okn_stage_pool.sv \
	$(ROOT)/rtl/units/okn_stage_buf.sv \
	$(ROOT)/rtl/units/okn_dm_write_sched.sv \
	$(ROOT)/rtl/units/okn_dm_land.sv \
	$(ROOT)/rtl/units/okn_dm_write_post.sv \
	$(ROOT)/rtl/units/okn_dm_to_dev.sv \
	$(ROOT)/rtl/units/okn_dm_to_host.sv \
	$(ROOT)/rtl/units/okn_data_mover.sv \
	$(ROOT)/rtl/chk/okn_stage_buf_chk.sv \
	$(wildcard $(ROOT)/rtl/chk/okn_data_mover_chk.sv) \
	$(ROOT)/dv/unit/data_mover/tb_data_mover.sv

.PHONY: run build
run: build
	$(OUT)/Vtb_data_mover +verilator+rand+reset+2 +verilator+seed+$(SEED) \
		$(if $(SCENARIO),+scenario=$(SCENARIO))

build: $(OUT)/Vtb_data_mover

$(OUT)/Vtb_data_mover: $(SRCS)
	mkdir -p $(OUT)
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
		--x-initial unique --x-assign unique --top-module tb_data_mover -O2 \
		-Mdir $(OUT)/obj -o $(OUT)/Vtb_data_mover $(SRCS) >$(OUT)/build.log 2>&1 || \
		{ tail -n 30 $(OUT)/build.log; exit 1; }
