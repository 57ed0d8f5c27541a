# Top-level tests. Run from the repository root: make -f dv/top/run.mk run
# One binary is built, and each test is a run of it chosen by +TEST.

BUILD ?= build
VERILATOR ?= verilator
SEED ?= 1
JOBS ?= $(shell nproc)
TEST_TIMEOUT ?= 1200

TOP_OUT := $(BUILD)/top
TOP_BIN := $(TOP_OUT)/obj/Vokn_tb_top

TOP_TESTS := smoke_read read_write_flush prp2_two_page unaligned_prp1 chunk_in_beat prp_list \
	parse_errors admin_forward many_queues tail_beyond_size event_hold queue_size_two_wrap \
	cq_full_one_at_a_time data_read_tags axi_errors ftl_error_read reset_first_cycle \
	reset_mid_traffic cc_en_toggle shutdown two_tenants msix_mask_coalesce lat_doorbell_idle \
	lat_doorbell_urgent lat_parse lat_cpl lat_msix bw_read bw_write bw_list_page_end

# Cases found by the protocol models, and cases of the design review
TOP_TESTS_MODEL := admit_single_entry cq_room_consecutive_doorbells cq_room_shared_cq \
	cqe_back_to_back reset_admitted_unfetched sq2_cq2_wrap axi_decerr
TOP_TESTS_REVIEW := shutdown_aer cq_stall_isolation single_queue_contract single_queue_contract_144 \
	write_fairness stop_delete_race
TOP_TESTS_REUSE := sq_reuse_size2 sq_reuse_held sq_reuse_cq_backpressure
TOP_TESTS += $(TOP_TESTS_MODEL) $(TOP_TESTS_REVIEW) $(TOP_TESTS_REUSE)

# Firmware data tasks and the slot window
TOP_TESTS_FW := fw_identify fw_log_page_list fw_to_device fw_task_errors fw_cc_en_tasks \
	fw_slot_limit_ftl fw_dr07
TOP_TESTS_FW += fw_ft01_read_stream fw_h2d_write_backlog fw_slot_limit_tasks
TOP_TESTS += $(TOP_TESTS_FW)

# Cycle offset sweeps of requests that meet on one queue
TOP_TESTS_CLOSURE := inflight_first_admit split_fetch_cc_en delete_tag_release
TOP_TESTS += $(TOP_TESTS_CLOSURE)

# Random traffic of every kind with resets between epochs
TOP_TESTS_MIX := mix_stress
TOP_TESTS += $(TOP_TESTS_MIX)

# Firmware DELETE and CREATE of an SQ against admissions and the command tag count
TOP_TESTS_QTAGS := fw_delete_admit_race fw_create_enabled fw_create_urgent_full
TOP_TESTS += $(TOP_TESTS_QTAGS)

# Defects of the write post, byte regulator, coalescing, slot limit, event FIFO and urgent limit
TOP_TESTS_DEFECTS := write_error_no_post byte_rate_fraction coalesce_time_zero write_limit_lowered \
	unmask_disarm invalid_doorbell_events urgent_ninth
TOP_TESTS += $(TOP_TESTS_DEFECTS)

# Firmware completion posts around a controller reset
TOP_TESTS_RESET_CPL := reset_fw_cpl_post
TOP_TESTS += $(TOP_TESTS_RESET_CPL)

# Interrupt messages of CQEs a message already covers, and the byte TAT lead at the largest increment
TOP_TESTS_COVER := msix_covered_cqe byte_tat_lead
TOP_TESTS += $(TOP_TESTS_COVER)

# CC writes that leave CC.EN at 0 while the controller is disabled
TOP_TESTS_CC := cc_write_disabled shutdown_in_reset
TOP_TESTS += $(TOP_TESTS_CC)

TB_INCS := dv/tb/okn_tb_tests.sv dv/tb/okn_tb_tests_model.sv dv/tb/okn_tb_tests_review.sv \
	dv/tb/okn_tb_tests_reuse.sv dv/tb/okn_tb_tests_fw.sv dv/tb/okn_tb_tests_closure.sv \
	dv/tb/okn_tb_tests_mix.sv dv/tb/okn_tb_tests_qtags.sv \
	dv/tb/okn_tb_tests_defects.sv dv/tb/okn_tb_tests_reset_cpl.sv dv/tb/okn_tb_tests_cover.sv \
	dv/tb/okn_tb_tests_cc.sv

TB_SRCS := dv/tb/okn_ref_model.sv dv/tb/okn_tb_host_mem.sv dv/tb/okn_tb_host_drv.sv \
	dv/tb/okn_tb_ftl.sv dv/tb/okn_tb_fw.sv dv/tb/okn_tb_top.sv

TOP_FLAGS := --binary --timing --assert -j $(JOBS) --x-initial unique --x-assign unique -Wno-fatal \
	--timescale 1ns/1ps -Idv/tb

# An assertion failure is counted and reported, and the run goes on to the test's own verdict.
RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+$(SEED) +verilator+error+limit+1000000

# Seed sweeps: make -f dv/top/run.mk seeds SEEDS="1 2 3"
# One seed of every test takes about 20 minutes of CPU time. CI runs seed 1 only so that a 2-core
# machine stays inside two hours, and make seeds runs the others.
SEEDS ?= 1 2 3 4 5 6 7 8 9 10
CI_SEEDS := 1
SEED_RUN_EXTRA ?=
SEED_RUNS = $(foreach seed,$(SEEDS),$(TOP_TESTS:%=seed_$(seed)_%))

.PHONY: run build force seeds ci_seeds

run:
	@$(MAKE) --no-print-directory -f dv/top/run.mk build
	@$(MAKE) --no-print-directory -f dv/top/run.mk -j $(JOBS) $(TOP_TESTS:%=top_%)

build: $(TOP_BIN)

$(TOP_BIN): $(TB_SRCS) $(TB_INCS) $(wildcard rtl/*.f rtl/*.sv rtl/common/*.sv rtl/units/*.sv rtl/chk/*.sv)
	@mkdir -p $(TOP_OUT)
	@$(VERILATOR) $(TOP_FLAGS) -f rtl/okn.f -f rtl/okn_chk.f $(TB_SRCS) --top-module okn_tb_top \
		-Mdir $(TOP_OUT)/obj -o Vokn_tb_top >$(TOP_OUT)/build.log 2>&1 || \
		{ tail -n 20 $(TOP_OUT)/build.log; echo "TEST FAIL top_build: build failed"; exit 1; }

force:

# Verdict of one run from its log in $$log and exit code in $$rc, with $$name the test as reported.
# Each assertion that failed and each testbench error follows the verdict as a TEST ERROR line.
define verdict
	grep -E '^MEASURE ' $$log; \
	asserts=$$(grep -c 'Assertion failed' $$log); \
	if [ "$$asserts" -ne 0 ]; then \
		first=$$(grep -m1 'Assertion failed' $$log | sed -E 's/.*Assertion failed in [^ ]*\.([A-Za-z_0-9]+):.*/\1/'); \
		own=$$(grep -m1 -oE '^TEST (PASS|FAIL)' $$log | cut -c6-); \
		echo "TEST FAIL $$name: $$asserts assertion failures, first $$first; testbench checks $${own:-none}"; \
		grep 'Assertion failed' $$log | sed -E 's/.*Assertion failed in [^ ]*\.([A-Za-z_0-9]+):.*/\1/' | sort | \
			uniq -c | while read -r count assertion; do \
			echo "TEST ERROR $$name: assertion $$assertion failed $$count times"; done; \
	elif grep -qE '^TEST (PASS|FAIL) ' $$log; then \
		grep -m1 -E '^TEST (PASS|FAIL) ' $$log | sed -E "s/^TEST (PASS|FAIL) [^: ]+/TEST \1 $$name/"; \
	elif [ "$$rc" -eq 124 ]; then \
		echo "TEST FAIL $$name: stopped at the wall-clock limit of $(TEST_TIMEOUT) s, see $$log"; \
	else \
		echo "TEST FAIL $$name: no verdict, see $$log"; \
	fi; \
	grep -E '^TEST ERROR ' $$log | sed -E "s/^TEST ERROR [^: ]+/TEST ERROR $$name/"
endef

top_%: $(TOP_BIN) force
	@log=$(TOP_OUT)/$*.log; name=top_$*; \
	timeout $(TEST_TIMEOUT) $(TOP_BIN) +TEST=$* +SEED=$(SEED) $(RUN_FLAGS) >$$log 2>&1; rc=$$?; \
	$(verdict)

seeds:
	@$(MAKE) --no-print-directory -f dv/top/run.mk build
	@mkdir -p $(TOP_OUT)
	@$(MAKE) --no-print-directory -f dv/top/run.mk -j $(JOBS) $(SEED_RUNS) | tee $(TOP_OUT)/seeds.log
	@echo "seeds $(SEEDS): $$(grep -c '^TEST PASS' $(TOP_OUT)/seeds.log) passed," \
		"$$(grep -c '^TEST FAIL' $(TOP_OUT)/seeds.log) failed"

ci_seeds:
	@$(MAKE) --no-print-directory -f dv/top/run.mk SEEDS="$(CI_SEEDS)" seeds

# One run of the sweep, seed_<seed>_<test>. Its verdict names the seed after the test.
seed_%: $(TOP_BIN) force
	@seed=$(firstword $(subst _, ,$*)); test=$(patsubst $(firstword $(subst _, ,$*))_%,%,$*); \
	mkdir -p $(TOP_OUT)/seed$$seed; log=$(TOP_OUT)/seed$$seed/$$test.log; name="top_$$test seed $$seed"; \
	timeout $(TEST_TIMEOUT) $(TOP_BIN) +TEST=$$test +SEED=$$seed +verilator+rand+reset+2 \
		+verilator+seed+$$seed +verilator+error+limit+1000000 $(SEED_RUN_EXTRA) >$$log 2>&1; rc=$$?; \
	$(verdict)
