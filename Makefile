SHELL := bash
.SHELLFLAGS := -o pipefail -c
JOBS ?= $(shell nproc)
FLOW_HOME ?= /opt/orfs/flow
export FLOW_HOME
include syn/reduced.mk
comma := ,
space := $(subst ,, )

# SHIPPED BUILDS
# A build is top:sources[:NAME=value,...]. A file list names its top on its first line
# (// top: lmf_name). A common module is built from its own file, with rtl/common as the library.
FILE_LISTS := $(sort $(filter-out rtl/common/%,$(wildcard rtl/*.f rtl/*/*.f)))
COMMON_MODULES := $(sort $(wildcard rtl/common/lmf_*.v))
BUILDS := $(foreach list,$(FILE_LISTS),$(shell sed -n '1s|^// *top: *||p' $(list)):$(list)) \
	$(foreach module,$(COMMON_MODULES),$(basename $(notdir $(module))):$(module))

# The whole block goes first. It is the longest lint by far, so its Verilator and slang runs are
# separate jobs, and the other builds run beside them.
TOP_BUILD := lmf_top:rtl/lmf.f
BUILDS := $(filter $(TOP_BUILD),$(BUILDS)) $(filter-out $(TOP_BUILD),$(BUILDS))
LINT_BUILDS := $(foreach build,$(BUILDS),$(if $(filter $(TOP_BUILD),$(build)),$(build)::verilator $(build)::slang,$(build)))

# Elab reads the file lists at the reduced lane count, which read_slang ignores on a top without
# that parameter. The checks concern structure that every lane repeats, and at full size the NTT
# unit alone needs 7 minutes and 6 GB.
REDUCED := $(subst $(space),$(comma),$(strip $(REDUCED_PARAMS)))

# At 16 lanes a row is one store beat and one word-fetch group, so the store path and the word
# fetch take branches that the shipped size does not. The whole block is read once more at 32
# lanes, which instantiates the same generate branches as 256 lanes, and it starts first.
WIDE_PARAMS := LANES=32

# The permutation unit takes the longest after the whole block, so it starts beside it.
PERM_BUILD := lmf_perm_top:rtl/perm/perm.f
ELAB_ORDER := $(filter $(TOP_BUILD),$(BUILDS)) $(filter $(PERM_BUILD),$(BUILDS)) \
	$(filter-out $(TOP_BUILD) $(PERM_BUILD),$(BUILDS))
ELAB_BUILDS := $(addsuffix :$(WIDE_PARAMS),$(filter $(TOP_BUILD),$(BUILDS))) \
	$(foreach build,$(ELAB_ORDER),$(build)$(if $(filter %.f,$(build)),:$(REDUCED)))

# UNIT SYNTHESIS
SYNTH_UNITS := \
	lmf_modmul_lane:rtl/common/lmf_modmul_lane.v \
	lmf_bfly_r4:rtl/common/lmf_bfly_r4.v \
	lmf_spm_slice:rtl/spm/lmf_spm_slice.v
TOP_UNITS := host ctx cmd sb mmu spm dma key mau ntt perm scale rel

# Modules repeated per lane, each built once in this order with its parameters in the design. A
# leaf is a black box with its own timing model in every leaf after it and in every unit.
SYNTH_LEAVES := \
	lmf_modmul_lane:rtl/common/lmf_modmul_lane.v:META_WIDTH=1 \
	lmf_modmul_lane:rtl/common/lmf_modmul_lane.v:META_WIDTH=40 \
	lmf_modmul_lane:rtl/common/lmf_modmul_lane.v:META_WIDTH=74 \
	lmf_modmul_lane:rtl/common/lmf_modmul_lane.v:META_WIDTH=80 \
	lmf_ntt_bfly:rtl/ntt/ntt.f \
	lmf_mau_lane:rtl/mau/mau.f \
	lmf_scale_lane:rtl/scale/scale.f \
	lmf_spm_slice:rtl/spm/spm.f \
	lmf_spm_lane:rtl/spm/spm.f

.PHONY: help test coverage top-target lint elab formal model synth synth-unit pnr netlist-sim mutants mutants-proof clean

help:
	@echo "make test         unit and top-level tests in Verilator and Icarus"
	@echo "make coverage     line, branch and cover point coverage of make test (runs it when its data is missing)"
	@echo "make top-target   256-lane top-level target tests (not in CI)"
	@echo "make lint         Verilator -Wall and slang on every shipped build"
	@echo "make elab         Yosys elaboration, no latch, loop, undriven or multiply driven net"
	@echo "make formal       SymbiYosys proofs of ordering, ownership, burst IDs and progress bounds"
	@echo "make model        Murphi protocol models (not in CI)"
	@echo "make synth        ASAP7 slow-corner synthesis of the full-size design, leaves first, then each unit"
	@echo "make synth-unit   ASAP7 slow-corner synthesis and timing of the critical units"
	@echo "make pnr          ASAP7 layout of PNR_BLOCKS at the reduced size, both corners (not in CI)"
	@echo "make netlist-sim  synthesized netlist of each of PNR_BLOCKS in lmf_top, one test and reset from X"
	@echo "make mutants      one-line RTL faults from dv/mutants.tsv against their unit tests"
	@echo "make mutants-proof  equivalence proofs of the mutants that no test can kill"
	@echo "make clean        remove build/"
	@echo "JOBS=n sets the parallel job count (default $(JOBS))."

test:
	dv/scripts/run_all.sh build/test

# The Verilator runs of make test write the data, so the suite runs here only when it is missing or
# older than the sources.
coverage:
	@dv/scripts/coverage.sh build/test

# The 256-lane simulations run for minutes, so their build is optimized. The 65,536-point key
# switch runs for about 40 minutes, past the runner's default limit of 20.
top-target:
	COVERAGE=0 CXX_OPT=-O1 BUILD_JOBS=$(JOBS) TEST_TIMEOUT=3600 dv/scripts/run_all.sh build/top-target $(dir $(wildcard dv/top/*/full_size))

lint:
	@test -n "$(strip $(BUILDS))" || { echo "FAIL  lint: no builds under rtl/"; exit 1; }
	@printf '%s\n' $(LINT_BUILDS) | xargs -P $(JOBS) -n 1 dv/scripts/lint.sh build/lint | sort -k 3

elab:
	@test -n "$(strip $(BUILDS))" || { echo "FAIL  elab: no builds under rtl/"; exit 1; }
	@printf '%s\n' $(ELAB_BUILDS) | xargs -P $(JOBS) -n 1 dv/scripts/elab.sh build/elab | sort -k 3

formal:
	@JOBS=$(JOBS) dv/formal/run.sh build/formal

model:
	dv/murphi/run.sh

synth:
	LEAVES="$(SYNTH_LEAVES)" UNITS="$(TOP_UNITS)" syn/synth_full.sh build/synth

synth-unit:
	@printf '%s\n' $(SYNTH_UNITS) | xargs -P $(JOBS) -n 1 syn/synth_unit.sh build/synth-unit

# LAYOUT
# Units laid out at the reduced size of syn/reduced.mk, one after another. Each runs to the end
# whether or not an earlier one failed.
PNR_BLOCKS ?= host rel

pnr:
	@status=0; for block in $(PNR_BLOCKS); do syn/pnr.sh build/pnr $$block || status=1; done; exit $$status

netlist-sim:
	@status=0; for block in $(PNR_BLOCKS); do JOBS=$(JOBS) syn/netlist_sim.sh build/netlist-sim $$block || status=1; done; exit $$status

mutants:
	@JOBS=$(JOBS) dv/scripts/mutants_run.sh

mutants-proof:
	@JOBS=$(JOBS) dv/formal/mutants/prove.sh

clean:
	rm -rf build
