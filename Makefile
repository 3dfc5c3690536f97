SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c

include tools/tools.mk

RTL_F := rtl/cfi.f
TOP := cfi_top

.PHONY: ci lint test elab tables synth pnr atan-bound formal clean mutants

ci: lint elab formal coverage mutants test

lint:
	mkdir -p build
	verilator --lint-only -Wall -Wno-fatal --top-module $(TOP) rtl/lint.vlt -f $(RTL_F) -f dv/macros.f 2>&1 | tee build/lint.log
	! grep -q '%Warning\|%Error' build/lint.log
	slang --top $(TOP) -f $(RTL_F) -f dv/macros.f --lint-only

test:
	$(RUN_TESTS) dv/tests.list $(TESTS)

elab:
	$(ELAB)

tables:
	python3 rtl/gen_est_tables.py > rtl/cfi_est_tables_pkg.sv

synth:
	mkdir -p build/synth
	$(SYNTH_RUN) build/synth $$(nproc) > build/synth/synth.log 2>&1 || { tail -20 build/synth/synth.log; exit 1; }
	cat build/synth/area.rpt
	head -3 build/synth/timing.rpt
	cat build/synth/units.rpt
	grep -c '^Endpoint' build/synth/timing.rpt || true

# layout of each unit, or of those named by UNITS
pnr:
	bash tools/pnr.sh $(UNITS)

atan-bound:
	python3 dv/numpy/atan_bound.py

formal:
	mkdir -p build/formal
	sby -f dv/formal/corner_turn.sby --prefix build/formal/corner_turn
	sby -f dv/formal/ctrl_counters.sby --prefix build/formal/ctrl_counters

.PHONY: coverage
coverage:
	bash dv/coverage/run.sh

mutants:
	python3 dv/mutants/run.py

clean:
	rm -rf build
