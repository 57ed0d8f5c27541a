# SVA twins of the formal wrappers under random stimulus. Run from the repository root:
# make -f dv/formal/run.mk run

BUILD ?= build
OUT := $(BUILD)/formal/sim
SEED ?= 7

VERILATOR_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	--x-initial unique --x-assign unique -O1
PLUSARGS := +verilator+rand+reset+2 +verilator+seed+$(SEED)

COMMON := rtl/common/okn_pkg.sv rtl/common/okn_fifo.sv rtl/common/okn_ram_1r1w.sv
CPL := $(COMMON) rtl/common/okn_fifo_ram.sv rtl/units/okn_cpl_cq.sv rtl/units/okn_cpl.sv

SRC_tag_free_list := $(COMMON) rtl/units/okn_cmd_tag_free_list.sv \
	dv/formal/tag_free_list/okn_formal_tag_free_list.sv \
	dv/formal/tag_free_list/tb_formal_tag_free_list.sv
SRC_cpl_join := $(CPL) dv/formal/cpl_join/okn_formal_cpl_join.sv \
	dv/formal/cpl_join/tb_formal_cpl_join.sv
SRC_cpl_order := $(CPL) rtl/units/okn_axi_wr_mux.sv \
	dv/formal/cpl_order/okn_formal_cpl_order.sv \
	dv/formal/cpl_order/tb_formal_cpl_order.sv
SRC_wr_order := $(COMMON) rtl/units/okn_axi_wr_mux.sv \
	dv/formal/wr_order/okn_formal_wr_order.sv \
	dv/formal/wr_order/tb_formal_wr_order.sv

SRC_cq_room := rtl/common/okn_pkg.sv rtl/common/okn_fifo.sv rtl/common/okn_ram_1r1w.sv \
	rtl/units/okn_arb_pick.sv rtl/units/okn_queue_state_ram.sv rtl/units/okn_queue_doorbell.sv \
	rtl/units/okn_queue_state.sv rtl/units/okn_queue_arb_count.sv rtl/units/okn_queue_arb.sv \
	dv/formal/cq_room/okn_formal_cq_room.sv dv/formal/cq_room/tb_formal_cq_room.sv

PROOFS := tag_free_list cpl_join cpl_order wr_order cq_room

.PHONY: run

run: $(addprefix run_,$(PROOFS))

run_%: $(OUT)/%/Vtb
	$(OUT)/$*/Vtb $(PLUSARGS)

.SECONDEXPANSION:
$(OUT)/%/Vtb: $$(SRC_$$*)
	mkdir -p $(OUT)/$*
	verilator $(VERILATOR_FLAGS) --top-module tb_formal_$* -Mdir $(OUT)/$* -o Vtb $(SRC_$*)
