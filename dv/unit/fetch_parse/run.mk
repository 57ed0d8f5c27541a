BUILD ?= build
VERILATOR ?= verilator
UNIT_SIM_FLAGS ?= --binary --timing --assert -Wno-fatal --x-initial unique --x-assign unique -j 4

FETCH_PARSE_OUT := $(BUILD)/unit/fetch_parse
FETCH_PARSE_SRCS := rtl/common/okn_pkg.sv rtl/common/okn_fifo.sv rtl/common/okn_fifo_ram.sv \
	rtl/common/okn_ram_1r1w.sv rtl/units/okn_cmd_tag_free_list.sv \
	rtl/units/okn_fetch_queue_list.sv rtl/units/okn_sqe_fetch.sv \
	rtl/units/okn_parse_ftl_queue.sv rtl/units/okn_parse.sv \
	rtl/chk/okn_sqe_fetch_chk.sv rtl/chk/okn_parse_chk.sv \
	dv/unit/fetch_parse/tb_fetch_parse.sv

# small: 8 I/O queues, 64 command tags, 8 fetch tags; release: the shipped sizes
FETCH_PARSE_SMALL := -GNUM_IO_QUEUES=8 -GNUM_CMD_TAGS=64 -GNUM_FETCH_TAGS=8 \
	-GCONFIG_NAME='"small"' -GRANDOM_COMMANDS=3000
FETCH_PARSE_RELEASE := -GNUM_IO_QUEUES=128 -GNUM_CMD_TAGS=1024 -GNUM_FETCH_TAGS=64 \
	-GCONFIG_NAME='"release"' -GRANDOM_COMMANDS=2000

.PHONY: run fetch_parse_small fetch_parse_release

run: fetch_parse_small fetch_parse_release

define fetch_parse_config
	@mkdir -p $(FETCH_PARSE_OUT)/$(1)
	@$(VERILATOR) $(UNIT_SIM_FLAGS) --top-module tb_fetch_parse $(2) \
		-Mdir $(FETCH_PARSE_OUT)/$(1)/obj -o tb_fetch_parse $(FETCH_PARSE_SRCS) \
		>$(FETCH_PARSE_OUT)/$(1)/build.log 2>&1 || \
		{ tail -n 20 $(FETCH_PARSE_OUT)/$(1)/build.log; \
		  echo "TEST FAIL fetch_parse_$(1): build failed"; exit 1; }
	@$(FETCH_PARSE_OUT)/$(1)/obj/tb_fetch_parse +verilator+rand+reset+2 +verilator+seed+$(3) \
		>$(FETCH_PARSE_OUT)/$(1)/sim.log 2>&1; rc=$$?; cat $(FETCH_PARSE_OUT)/$(1)/sim.log; \
		if [ $$rc -ne 0 ] && ! grep -q '^TEST FAIL' $(FETCH_PARSE_OUT)/$(1)/sim.log; then \
		  echo "TEST FAIL fetch_parse_$(1): simulation exited $$rc"; exit 1; fi
endef

fetch_parse_small:
	$(call fetch_parse_config,small,$(FETCH_PARSE_SMALL),7)

fetch_parse_release:
	$(call fetch_parse_config,release,$(FETCH_PARSE_RELEASE),19)
