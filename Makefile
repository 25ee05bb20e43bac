VARIANT ?= slc8
SEED    ?= 11
TESTS   ?=
UNITS   ?=
SEEDS   ?= 1 2 3 4 5 6 7 8 9 10
VARIANTS := slc8 slc2
RANDOM_TESTS := @(smoke_random|top_random_mix|top_random_clean|top_one_set|top_reset|top_commit_stream)
export TMPDIR ?= /tmp

.PHONY: all lint test seeds coverage elab model prove mutants synth synth-slice pnr pnr-check clean

all: lint test elab

# FORMAT
# Every SystemVerilog file must match verible-verilog-format's output. An
# include file of module items, whose first line of code is indented, is
# formatted inside a wrapper module to keep its indent. The model package is
# skipped because Verible rejects a select on a function result in it.
FORMAT_SKIP  := dv/top/tb_model_pkg.sv
FORMAT_FILES  = $(filter-out $(FORMAT_SKIP),$(sort $(shell find rtl dv -name '*.sv' -o -name '*.svh')))
FORMAT_FLAGS := --flagfile=rtl/lint/verible_format.flags --failsafe_success=false
format = if grep -m1 -v '^ *\(//.*\)\?$$' $(1) | grep -q '^  '; then \
	    { echo 'module format_wrapper;'; cat $(1); echo 'endmodule'; } | \
	      verible-verilog-format $(FORMAT_FLAGS) - | sed '1d;$$d'; \
	  else verible-verilog-format $(FORMAT_FLAGS) $(1); fi

lint:
	@for v in $(VARIANTS); do \
	  echo "lint $$v: verilator"; \
	  verilator --lint-only -Wall rtl/lint/verilator.vlt -f rtl/$$v.f --top-module slc_top_$$v || exit 1; \
	  echo "lint $$v: slang"; \
	  slang -q -f rtl/$$v.f --top slc_top_$$v || exit 1; \
	done
	@echo "lint: verible-verilog-format"; mkdir -p build; \
	unformatted=0; \
	for file in $(FORMAT_FILES); do \
	  $(call format,$$file) >build/format.sv && cmp -s build/format.sv $$file && continue; \
	  echo "not formatted: $$file"; diff $$file build/format.sv | head -10; \
	  unformatted=1; \
	done; \
	for file in $(FORMAT_SKIP); do echo "format not checked, Verible cannot parse it: $$file"; done; \
	[ $$unformatted -eq 0 ]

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
	bash syn/pnr.sh $(VARIANT) "$(PNR_BLOCKS)" "$(PNR_STEP)"

pnr-check:
	bash syn/pnr.sh $(VARIANT) "$(PNR_BLOCKS)" check

.PHONY: gate
gate:
	GATE_BLOCK=$(GATE_BLOCK) bash dv/gate/gate.sh $(VARIANT) $(GATE_NETLIST)

clean:
	rm -rf build
