VARIANT ?= slc8
SEED    ?= 11
TESTS   ?=
UNITS   ?=
SEEDS   ?= 1 2 3 4 5 6 7 8 9 10
VARIANTS := slc8 slc2
RANDOM_TESTS := @(smoke_random|top_random_mix|top_random_clean|top_one_set|top_reset|top_commit_stream)
export TMPDIR ?= /tmp

.PHONY: all lint test seeds coverage elab model prove mutants synth synth-slice pnr clean

all: lint test elab

lint:
	@for v in $(VARIANTS); do \
	  echo "lint $$v: verilator"; \
	  verilator --lint-only -Wall rtl/lint/verilator.vlt -f rtl/$$v.f --top-module slc_top_$$v || exit 1; \
	  echo "lint $$v: slang"; \
	  slang -q -f rtl/$$v.f --top slc_top_$$v || exit 1; \
	done

test:
	bash dv/run_tests.sh $(VARIANT) $(SEED) "$(TESTS)"

# Random tests over further seeds, outside CI
seeds:
	bash dv/run_tests.sh $(VARIANT) "$(SEEDS)" '$(if $(TESTS),$(TESTS),$(RANDOM_TESTS))'

# Line, branch and cover property coverage of both variants, outside CI
coverage:
	SEED=$(SEED) bash dv/coverage.sh "$(VARIANTS)" "$(TESTS)"

elab:
	@for v in $(VARIANTS); do bash syn/elab.sh $$v || exit 1; done

model:
	$(MAKE) -C dv/model

prove:
	bash dv/formal/prove.sh

mutants:
	bash dv/mutants/run.sh $(VARIANT) $(SEED) "$(UNITS)"

synth:
	bash syn/synth.sh $(VARIANT)

synth-slice:
	bash syn/synth.sh $(VARIANT) slc_slice syn/slice.f

pnr:
	bash syn/pnr.sh $(VARIANT)

clean:
	rm -rf build
