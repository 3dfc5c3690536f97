# simulator, synthesis and equivalence commands; everything else in the Makefile is tool-neutral
SIM ?= poppy sim
SIM_FLAGS ?= --timescale 1ns/1ps
SYNTH ?= gatesyn
RUN_TESTS ?= bash tools/run_tests.sh
ELAB ?= bash tools/elab.sh
SYNTH_RUN ?= gatesyn tools/synth.tcl
SYNTH_CHECK ?= bash tools/synth_check.sh
SYNTH_UNIT_RUN ?= gatesyn tools/synth_unit.tcl
SYNTH_ECF_RUN ?= bash tools/synth_kept.sh tools/synth_ecf.tcl cfi_ecf_top
SYNTH_DAS_RUN ?= bash tools/synth_kept.sh tools/synth_das.tcl cfi_das_top
