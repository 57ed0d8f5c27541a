# Oakham-NVMe build targets. Outputs go to $(BUILD).

BUILD ?= $(CURDIR)/build
export BUILD
export TMPDIR ?= /tmp

.PHONY: all lint test seeds elab formal coverage model rate mutants synth pnr unitpnr gate clean ci

all: lint test elab

lint:
	bash scripts/lint.sh

test:
	bash scripts/run_tests.sh

seeds:
	$(MAKE) --no-print-directory -f dv/top/run.mk seeds

elab:
	bash scripts/elab.sh

formal:
	bash dv/formal/run_formal.sh

coverage:
	bash scripts/coverage.sh

model:
	bash dv/model/run_models.sh

rate:
	$(MAKE) -f dv/unit/reg_arb/run.mk rate

mutants:
	python3 scripts/mutants.py run

synth:
	bash syn/run_flow.sh synth

pnr:
	bash syn/run_flow.sh pnr

unitpnr:
	bash syn/run_flow.sh unitpnr $(UNIT)

gate:
	bash dv/gate/run_gate.sh $(UNIT)

clean:
	rm -rf $(BUILD)

ci:
	bash scripts/ci.sh
