# Host memory port unit tests. Run from the repository root: make -f dv/unit/axi_mux/run.mk run

BUILD ?= build
OUT := $(BUILD)/unit/axi_mux
SEED ?= 7
TESTS := axi_rd_mux axi_wr_mux

VERILATOR_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	--x-initial unique --x-assign unique -O2 -j 4
PLUSARGS := +verilator+rand+reset+2 +verilator+seed+$(SEED)

COMMON := rtl/common/okn_pkg.sv rtl/common/okn_fifo.sv rtl/common/okn_ram_1r1w.sv
axi_rd_mux_SRC := $(COMMON) rtl/units/okn_axi_rd_mux.sv rtl/chk/okn_axi_rd_mux_chk.sv \
	dv/unit/axi_mux/tb_axi_rd_mux.sv
axi_wr_mux_SRC := $(COMMON) rtl/units/okn_axi_wr_mux.sv rtl/chk/okn_axi_wr_mux_chk.sv \
	dv/unit/axi_mux/tb_axi_wr_mux.sv

.PHONY: run build $(TESTS:%=run_%)

run: $(TESTS:%=run_%)



define test_rules
$(OUT)/$(1)/Vtb_$(1): $$($(1)_SRC)
	mkdir -p $(OUT)/$(1)
	verilator $(VERILATOR_FLAGS) --top-module tb_$(1) -Mdir $(OUT)/$(1) -o Vtb_$(1) $$($(1)_SRC)

run_$(1): $(OUT)/$(1)/Vtb_$(1)
	$(OUT)/$(1)/Vtb_$(1) $(PLUSARGS)
endef

$(foreach t,$(TESTS),$(eval $(call test_rules,$(t))))
