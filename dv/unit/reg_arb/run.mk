BUILD ?= build
VERILATOR ?= verilator
SEED ?= 3
TEST_TIMEOUT ?= 1800

REG_ARB_OUT := $(BUILD)/unit/reg_arb
REG_ARB_BIN := $(REG_ARB_OUT)/obj/tb_reg_arb
REG_ARB_TESTS := rate rate_tau0 burst window dr13 bytes idle deferred rate_tau0_short rate_many \
	limit_sweep

# CI measures 20,000 commands a group, make rate the 101,000 the rate target is stated for.
REG_ARB_RATE_TESTS := rate rate_tau0 rate_tau0_short rate_many
REG_ARB_RATE_COMMANDS := 101000

REG_ARB_SRCS := dv/unit/reg_arb/reg_arb_model_pkg.sv dv/unit/reg_arb/reg_arb_env.sv \
	dv/unit/reg_arb/reg_arb_monitor.sv dv/unit/reg_arb/tb_reg_arb.sv

REG_ARB_FLAGS := --binary --timing --assert -Wno-fatal --x-initial unique --x-assign unique -j 3 \
	--top-module tb_reg_arb

# An assertion failure is counted and reported, and the run goes on to the test's own verdict.
REG_ARB_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+$(SEED) +verilator+error+limit+1000000

.PHONY: run rate build force

run:
	@$(MAKE) --no-print-directory -f dv/unit/reg_arb/run.mk build
	@$(MAKE) --no-print-directory -f dv/unit/reg_arb/run.mk -j $(words $(REG_ARB_TESTS)) \
		$(REG_ARB_TESTS:%=test_%)

rate:
	@$(MAKE) --no-print-directory -f dv/unit/reg_arb/run.mk build
	@$(MAKE) --no-print-directory -f dv/unit/reg_arb/run.mk -j $(words $(REG_ARB_RATE_TESTS)) \
		$(REG_ARB_RATE_TESTS:%=long_%)

build: $(REG_ARB_BIN)

$(REG_ARB_BIN): $(REG_ARB_SRCS) $(wildcard rtl/*.f rtl/common/*.sv rtl/units/*.sv rtl/chk/*.sv)
	@mkdir -p $(REG_ARB_OUT)
	@$(VERILATOR) $(REG_ARB_FLAGS) -Mdir $(REG_ARB_OUT)/obj -o tb_reg_arb -f rtl/okn.f -f rtl/okn_chk.f \
		$(REG_ARB_SRCS) \
		>$(REG_ARB_OUT)/build.log 2>&1 || \
		{ tail -n 20 $(REG_ARB_OUT)/build.log; echo "TEST FAIL reg_arb_build: build failed"; exit 1; }

force:

test_%: $(REG_ARB_BIN) force
	@log=$(REG_ARB_OUT)/$*.log; \
	timeout $(TEST_TIMEOUT) $(REG_ARB_BIN) +TEST=$* $(REG_ARB_RUN_FLAGS) >$$log 2>&1; \
	grep -E '^MEASURE ' $$log; \
	asserts=$$(grep -c 'Assertion failed' $$log); \
	if [ "$$asserts" -ne 0 ]; then \
		first=$$(grep -m1 'Assertion failed' $$log); \
		echo "TEST FAIL reg_arb_$*: $$asserts assertion failures, first: $$first"; \
	elif grep -qE '^TEST (PASS|FAIL) ' $$log; then \
		grep -E '^TEST (PASS|FAIL|ERROR) ' $$log; \
	else \
		echo "TEST FAIL reg_arb_$*: no verdict, see $$log"; \
	fi

long_%: $(REG_ARB_BIN) force
	@log=$(REG_ARB_OUT)/long_$*.log; \
	timeout $(TEST_TIMEOUT) $(REG_ARB_BIN) +TEST=$* +COMMANDS=$(REG_ARB_RATE_COMMANDS) \
		$(REG_ARB_RUN_FLAGS) >$$log 2>&1; \
	grep -E '^MEASURE ' $$log; \
	asserts=$$(grep -c 'Assertion failed' $$log); \
	if [ "$$asserts" -ne 0 ]; then \
		first=$$(grep -m1 'Assertion failed' $$log); \
		echo "TEST FAIL reg_arb_$*: $$asserts assertion failures, first: $$first"; \
	elif grep -qE '^TEST (PASS|FAIL) ' $$log; then \
		grep -E '^TEST (PASS|FAIL|ERROR) ' $$log; \
	else \
		echo "TEST FAIL reg_arb_$*: no verdict, see $$log"; \
	fi
