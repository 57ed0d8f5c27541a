# Queue arbitration unit tests. Run from the repository root: make -f dv/unit/queue_arb/run.mk run

BUILD ?= build
OUT := $(BUILD)/unit/queue_arb
SEED ?= 1

RTL := rtl/common/okn_pkg.sv rtl/common/okn_fifo.sv rtl/common/okn_ram_1r1w.sv rtl/units/okn_arb_pick.sv \
	rtl/units/okn_queue_state_ram.sv rtl/units/okn_queue_doorbell.sv rtl/units/okn_queue_state.sv rtl/units/okn_queue_arb_count.sv rtl/units/okn_queue_arb.sv \
	rtl/chk/okn_queue_arb_chk.sv

CASES := unit_queue_arb_owed_collision unit_queue_arb_stop_race unit_queue_arb_group_allowance \
	unit_queue_arb_recreate unit_queue_arb_delete_release unit_queue_arb_tag_accounting \
	unit_queue_arb_create_busy unit_queue_arb_urgent_limit

SIM_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --x-initial unique \
	--x-assign unique -CFLAGS -O1

.PHONY: run cases

run: $(OUT)/Vtb_okn_queue_arb cases
	$(OUT)/Vtb_okn_queue_arb +verilator+rand+reset+2 +verilator+seed+$(SEED)

# A run that ends without its own verdict, for instance on an assertion, is a failure.
cases: $(OUT)/cases/Vtb_queue_arb_cases
	@for test in $(CASES); do \
		log=$(OUT)/cases/$$test.log; \
		$(OUT)/cases/Vtb_queue_arb_cases +TEST=$$test +verilator+rand+reset+2 \
			+verilator+seed+$(SEED) >$$log 2>&1; \
		grep -E '^(TEST|\[)' $$log; \
		grep -qE "^TEST (PASS|FAIL) $$test" $$log || echo "TEST FAIL $$test: no verdict, see $$log"; \
	done

$(OUT)/Vtb_okn_queue_arb: $(RTL) dv/unit/queue_arb/tb_okn_queue_arb.sv
	mkdir -p $(OUT)
	verilator $(SIM_FLAGS) --top-module tb_okn_queue_arb -Mdir $(OUT) -o Vtb_okn_queue_arb \
		$(RTL) dv/unit/queue_arb/tb_okn_queue_arb.sv

$(OUT)/cases/Vtb_queue_arb_cases: $(RTL) dv/unit/queue_arb/tb_queue_arb_cases.sv
	mkdir -p $(OUT)/cases
	verilator $(SIM_FLAGS) --top-module tb_queue_arb_cases -Mdir $(OUT)/cases \
		-o Vtb_queue_arb_cases $(RTL) dv/unit/queue_arb/tb_queue_arb_cases.sv
