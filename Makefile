SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c

include tools/tools.mk

RTL_F := rtl/cfi.f
TOP := cfi_top
ECF_F := rtl/ecf.f
ECF_TOP := cfi_ecf_top
DAS_F := rtl/das.f
DAS_TOP := cfi_das_top
TEST_LISTS := dv/tests.list:$(RTL_F):$(TOP) dv/ecf/tests.list:$(ECF_F):$(ECF_TOP) dv/das/tests.list:$(DAS_F):$(DAS_TOP)

.PHONY: ci lint test elab tables cases precision-study ecf-cases ecf-precision-study ecf-jacobi-study synth synth-cfi synth-ecf synth-das synth-ecf-units pnr atan-bound formal clean mutants \
  das-cases das-precision-study synth-das-units

# the long checks run side by side, each with its own build folder and a share of the cores, and the tests last
CI_SHARE ?= 4
ci: lint elab
	JOBS=$(CI_SHARE) $(MAKE) -j --output-sync=target MUTANT_FLAGS='--jobs $(CI_SHARE)' formal coverage mutants
	$(MAKE) test

lint:
	mkdir -p build
	verilator --lint-only -Wall -Wno-fatal --top-module $(TOP) rtl/lint.vlt -f $(RTL_F) -f dv/macros.f 2>&1 | tee build/lint.log
	! grep -q '%Warning\|%Error' build/lint.log
	slang --top $(TOP) -f $(RTL_F) -f dv/macros.f --lint-only
	verilator --lint-only -Wall -Wno-fatal --top-module $(ECF_TOP) rtl/lint.vlt -f $(ECF_F) -f dv/macros.f 2>&1 \
	  | tee build/lint_ecf.log
	! grep -q '%Warning\|%Error' build/lint_ecf.log
	slang --top $(ECF_TOP) -f $(ECF_F) -f dv/macros.f --lint-only
	verilator --lint-only -Wall -Wno-fatal --top-module $(DAS_TOP) rtl/lint.vlt -f $(DAS_F) -f dv/macros.f 2>&1 \
	  | tee build/lint_das.log
	! grep -q '%Warning\|%Error' build/lint_das.log
	slang --top $(DAS_TOP) -f $(DAS_F) -f dv/macros.f --lint-only

test:
	$(RUN_TESTS) '$(TESTS)' $(TEST_LISTS)

elab:
	$(ELAB) $(TOP) $(RTL_F)
	$(ELAB) $(ECF_TOP) $(ECF_F)
	$(ELAB) $(DAS_TOP) $(DAS_F)

tables:
	python3 rtl/gen_est_tables.py > rtl/cfi_est_tables_pkg.sv
	python3 rtl/gen_ecf_rsqrt_table.py > rtl/cfi_ecf_rsqrt_table_pkg.sv
	python3 rtl/gen_das_recip_table.py > rtl/cfi_das_recip_table_pkg.sv

synth: synth-cfi synth-ecf synth-das

# one block's synthesis at the slow corner: reports in build/synth (color flow) or build/synth_ecf. Each fails
# on a missed clock.
synth-cfi: SYNTH_OUT = build/synth
synth-cfi:
	mkdir -p $(SYNTH_OUT)
	rm -f $(SYNTH_OUT)/*.rpt $(SYNTH_OUT)/cfi_top.v
	$(SYNTH_RUN) $(SYNTH_OUT) $$(nproc) > $(SYNTH_OUT)/synth.log 2>&1 \
	  || { tail -20 $(SYNTH_OUT)/synth.log; exit 1; }
	cat $(SYNTH_OUT)/area.rpt
	head -3 $(SYNTH_OUT)/timing.rpt
	cat $(SYNTH_OUT)/units.rpt
	$(SYNTH_CHECK) $(SYNTH_OUT)

# a whole-block synthesis with its units kept, timed as one netlist: fails on a missed clock, as written or by
# the estimate of layout; the words are the run command, the report folder and the top
define kept_synth
	$(1) || { tail -20 $(2)/synth.log; exit 1; }
	cat $(2)/summary.rpt $(2)/results.rpt $(2)/memories.rpt
	grep -E '^(unit|Endpoint)' $(2)/units.rpt
	slack=$$(awk '$$1 == "worst" {print $$3; exit}' $(2)/timing.rpt); \
	[ -n "$$slack" ] || { echo "no worst slack in $(2)/timing.rpt"; exit 1; }; \
	estimate=$$(awk '$$1 == "estimate" {print $$3}' $(2)/estimate_slack.rpt); \
	echo "worst setup slack $$slack ps, $$(grep -c '^Endpoint' $(2)/timing.rpt || true) failing endpoints listed"; \
	echo "worst setup slack by the estimate of layout $$estimate ps"; \
	if awk -v slack=$$slack -v estimate=$$estimate \
	  'BEGIN {exit !(slack < 0 || estimate !~ /^-?[0-9.]+$$/ || estimate < 0)}'; then \
	  echo "$(3) misses the clock"; exit 1; fi
endef

# the eigenvector clutter filter and the beamformer with their units kept, on 4 threads by default
ECF_SYNTH_OUT := build/synth_ecf
ECF_SYNTH_THREADS ?= 4
synth-ecf:
	$(call kept_synth,$(SYNTH_ECF_RUN) $(ECF_SYNTH_OUT) $(ECF_SYNTH_THREADS),$(ECF_SYNTH_OUT),$(ECF_TOP))

DAS_SYNTH_OUT := build/synth_das
DAS_SYNTH_THREADS ?= 4
synth-das:
	$(call kept_synth,$(SYNTH_DAS_RUN) $(DAS_SYNTH_OUT) $(DAS_SYNTH_THREADS),$(DAS_SYNTH_OUT),$(DAS_TOP))

cases:
	python3 dv/numpy/clutter_cases.py

precision-study:
	python3 dv/numpy/precision_study.py

# the eigenvector clutter filter's accuracy cases and its bit-exact format study
ecf-cases:
	python3 dv/ecf/numpy/ecf_cases.py

ecf-precision-study:
	python3 dv/ecf/numpy/precision_study.py

# convergence of the Rayleigh-Ritz step's sweeps on random Hermitian matrices of every K
ecf-jacobi-study:
	python3 dv/ecf/numpy/precision_study.py --jacobi 200 --jobs $(or $(JOBS),2)

# the beamformer's channel data cases and its bit-exact format study
das-cases:
	python3 dv/das/numpy/das_cases.py

das-precision-study:
	python3 dv/das/numpy/precision_study.py

# units synthesized alone, a line of cells, area and slack per unit: the units, the report folder and the file
# list; SYNTH_THREADS sets the thread count (all cores by default)
define unit_synth
	status=0; \
	for unit in $(1); do \
	  out=$(2)/$$unit; mkdir -p $$out; rm -f $$out/*.rpt; \
	  $(SYNTH_UNIT_RUN) $$out $$unit $${SYNTH_THREADS:-$$(nproc)} $(3) > $$out/synth.log 2>&1 || status=1; \
	  cells=$$(awk '/ cells$$/ {print $$1; exit}' $$out/cells.rpt 2>/dev/null); \
	  area=$$(awk '$$1 == "area" {print $$2}' $$out/area.rpt 2>/dev/null); \
	  slack=$$(awk '$$1 == "worst" {print $$3}' $$out/timing.rpt 2>/dev/null); \
	  [ -n "$$cells" ] && [ -n "$$area" ] && [ -n "$$slack" ] || { echo "$$unit: no report"; status=1; continue; }; \
	  echo "$$unit cells $$cells area $$area worst_slack $$slack"; \
	  if awk -v slack=$$slack 'BEGIN {exit !(slack < 0)}'; then echo "$$unit misses the clock"; status=1; fi; \
	done; \
	exit $$status
endef

# each unit of the beamformer synthesized alone
DAS_UNITS := cfi_das_ctrl cfi_das_ingest cfi_das_linegen cfi_das_lane cfi_das_sum cfi_das_output
synth-das-units:
	$(call unit_synth,$(or $(UNITS),$(DAS_UNITS)),build/synth_das,$(DAS_F))

# each unit of the eigenvector clutter filter synthesized alone
ECF_UNITS := cfi_ecf_ctrl cfi_ecf_ingest cfi_ecf_corner_turn cfi_ecf_correlator cfi_ecf_block_store \
  cfi_ecf_solver cfi_ecf_filter cfi_ecf_output
synth-ecf-units:
	$(call unit_synth,$(or $(UNITS),$(ECF_UNITS)),build/synth_ecf,$(ECF_F))

# layout of each unit of the three blocks, or of those named by UNITS; pnr-ecf and pnr-das lay out one block's
# units alone. The solver is laid out as its sub-units, which the
# synthesis chapter lists.
CFI_PNR_UNITS := cfi_ctrl cfi_ingest cfi_corner_turn cfi_wall_filter cfi_autocorr cfi_spatial_avg cfi_estimator \
  cfi_postproc cfi_axi_writer
ECF_PNR_UNITS := cfi_ecf_output cfi_ecf_ingest cfi_ecf_ctrl cfi_ecf_corner_turn cfi_ecf_block_store \
  cfi_ecf_correlator cfi_ecf_sv_lane cfi_ecf_sv_cstore cfi_ecf_sv_seq cfi_ecf_sv_tree cfi_ecf_rsqrt \
  cfi_ecf_jacobi cfi_ecf_filter
DAS_PNR_UNITS := cfi_das_output cfi_das_ingest cfi_das_sum cfi_das_linegen cfi_das_lane cfi_das_ctrl

.PHONY: pnr-ecf pnr-das
pnr:
	bash tools/pnr.sh $(or $(UNITS),$(CFI_PNR_UNITS) $(ECF_PNR_UNITS) $(DAS_PNR_UNITS))
	$(MAKE) netcheck

pnr-ecf:
	bash tools/pnr.sh $(or $(UNITS),$(ECF_PNR_UNITS))
	$(MAKE) equiv-ecf

pnr-das:
	bash tools/pnr.sh $(or $(UNITS),$(DAS_PNR_UNITS))
	$(MAKE) equiv-das

# routed netlist of each unit against its RTL, then each block's netlist in the simulator
equiv-cfi: EQUIV_UNITS = $(if $(UNITS),$(filter-out cfi_ecf_% cfi_das_%,$(UNITS)),$(CFI_PNR_UNITS))
equiv-ecf: EQUIV_UNITS = $(if $(UNITS),$(filter cfi_ecf_%,$(UNITS)),$(ECF_PNR_UNITS))
equiv-das: EQUIV_UNITS = $(if $(UNITS),$(filter cfi_das_%,$(UNITS)),$(DAS_PNR_UNITS))

.PHONY: equiv equiv-cfi equiv-ecf equiv-das gate netcheck
equiv: equiv-cfi equiv-ecf equiv-das

equiv-cfi equiv-ecf equiv-das:
	status=0; \
	for unit in $(EQUIV_UNITS); do \
	  bash tools/equiv.sh $$unit build/pnr/$$unit/results/asap7/$$unit/base/6_final.v \
	    build/pnr/$$unit/synth/stages || status=1; \
	done; \
	exit $$status

# each block's synthesized netlist in the simulator: the reset check from X and one top-level test
.PHONY: gate-cfi gate-ecf gate-das
gate: gate-cfi gate-ecf gate-das

gate-cfi:
	bash tools/gate_sim.sh cfi

gate-ecf:
	bash tools/gate_sim.sh ecf

gate-das:
	bash tools/gate_sim.sh das

netcheck: equiv gate

atan-bound:
	python3 dv/numpy/atan_bound.py

# one target a proof, so that make -j runs them side by side
FORMAL_PROOFS := corner_turn ctrl_counters axi_writer ecf_corner_turn ecf_block_store ecf_ctrl \
  das_halves das_order das_ctrl
formal: $(addprefix formal-,$(FORMAL_PROOFS))

formal-das_%:
	mkdir -p build/formal
	sby -f dv/das/formal/$*.sby --prefix build/formal/das_$*

formal-ecf_%:
	mkdir -p build/formal
	sby -f dv/ecf/formal/$*.sby --prefix build/formal/ecf_$*

formal-%:
	mkdir -p build/formal
	sby -f dv/formal/$*.sby --prefix build/formal/$*

.PHONY: coverage
coverage: coverage-cfi coverage-ecf coverage-das

coverage-%:
	bash dv/coverage/run.sh $*

mutants: mutants-cfi mutants-ecf mutants-das

mutants-cfi:
	python3 dv/mutants/run.py $(MUTANT_FLAGS)

mutants-ecf:
	python3 dv/mutants/run.py $(MUTANT_FLAGS) --table dv/ecf/mutants/table.tsv --waivers dv/ecf/mutants/waivers.tsv

mutants-das:
	python3 dv/mutants/run.py $(MUTANT_FLAGS) --table dv/das/mutants/table.tsv --waivers dv/das/mutants/waivers.tsv

clean:
	rm -rf build
