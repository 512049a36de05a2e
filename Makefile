# =============================================================================
# Makefile
# Lint, test, elab, model, mutants, proofs, ci, synth and pnr targets
# =============================================================================

SHELL      := /bin/bash
JOBS       ?= $(shell nproc)
TESTS      ?=
RUMUR_CC   := cc -O2 -mcx16
MODELS     := $(basename $(notdir $(wildcard model/*.m)))

.PHONY: all lint test elab model mutants mutant-proofs formal ci summary clean errors-full

all: lint test elab

lint:
	JOBS=$(JOBS) scripts/lint.sh

test:
	JOBS=$(JOBS) scripts/run_tests.sh $(TESTS)

elab:
	JOBS=$(JOBS) scripts/elab.sh

# Protocol models, run outside CI
model:
	@mkdir -p build/model
	@for m in $(MODELS); do \
	  echo "== model $$m"; \
	  rumur --output build/model/$$m.c model/$$m.m || exit 1; \
	  $(RUMUR_CC) -o build/model/$$m build/model/$$m.c -lpthread || exit 1; \
	  /usr/bin/time -f "$$m: %e s" build/model/$$m || exit 1; \
	done

# Full-length error run, outside CI
# The 10,000 checked injections are shared by fixed seeds that run side by
# side, each in rounds of 96 injections from four lane clusters at once,
# ERRORS_FULL_DEPTH lanes a cluster. The build
# takes the optimisation of ERRORS_FULL_OPT. The watchdog is lifted, so the
# runner's 600 s limit does not apply, and both hang checks stay.
ERRORS_FULL_SEEDS      ?= 1 2 3 4 5 6 7 8
ERRORS_FULL_INJECTIONS ?= 1250
ERRORS_FULL_ROUND      ?= 96
ERRORS_FULL_LANES      ?= 4
ERRORS_FULL_DEPTH      ?= 2
ERRORS_FULL_TIMEOUT    ?= 16
ERRORS_FULL_JOBS       ?= 8
ERRORS_FULL_OPT        ?= -O1
ERRORS_FULL_DIR        := build/errors_full
# A finished build of the same sources may be named instead, which skips the
# build (for example ERRORS_FULL_OBJ=build/unit/top/obj)
ERRORS_FULL_OBJ        ?=

errors-full:
	@mkdir -p $(ERRORS_FULL_DIR)
	@if [ -z "$(ERRORS_FULL_OBJ)" ]; then \
	  BUILD_OPT=$(ERRORS_FULL_OPT) scripts/timed.sh build scripts/build_test.sh top $(ERRORS_FULL_DIR)/obj > $(ERRORS_FULL_DIR)/build.log 2>&1 || \
	  { echo "BUILD FAILED top (see $(ERRORS_FULL_DIR)/build.log)"; exit 1; }; \
	  tail -1 $(ERRORS_FULL_DIR)/build.log; fi
	@SEEDS="$(ERRORS_FULL_SEEDS)" INJECTIONS=$(ERRORS_FULL_INJECTIONS) ROUND=$(ERRORS_FULL_ROUND) \
	  LANES=$(ERRORS_FULL_LANES) LANE_DEPTH=$(ERRORS_FULL_DEPTH) TIMEOUT_UNITS=$(ERRORS_FULL_TIMEOUT) \
	  JOBS=$(ERRORS_FULL_JOBS) \
	  scripts/errors_full.sh $(or $(ERRORS_FULL_OBJ),$(ERRORS_FULL_DIR)/obj) $(ERRORS_FULL_DIR)

mutants:
	scripts/mutant_run.sh -j $(JOBS)

# Induction proofs of the equivalent mutants, JOBS rows at a time
mutant-proofs:
	JOBS=$(JOBS) scripts/mutant_proofs.sh

# SymbiYosys proofs of the common blocks and crossbar queues at small sizes
formal:
	JOBS=$(JOBS) scripts/formal.sh

# Every check of the per-landing CI, then one closing line. Lint and the
# elaborations run beside the tests at the lowest priority, so they take only
# the cores that the tests leave idle, and their output follows the tests'.
# The mutants come next, then the proofs of the rows marked equivalent beside
# the formal proofs, each on half the jobs, and their output in that order.
# Every proof keeps one core, so its time limit means the same as when it
# runs alone. The free space is printed first and the peak size of build/
# last, before the closing line.
CI_PROOF_JOBS  = $(shell echo $$(( $(JOBS) > 1 ? $(JOBS) / 2 : 1 )))
CI_FORMAL_JOBS = $(shell echo $$(( $(JOBS) > 1 ? $(JOBS) - $(JOBS) / 2 : 1 )))

ci:
	@rm -rf build/results build/ci
	@mkdir -p build/ci
	@scripts/disk_use.sh free
	@(scripts/disk_use.sh watch build/ci/disk_peak >/dev/null 2>&1 &)
	@start=$$(date +%s); \
	  (nice -n 19 scripts/timed.sh lint $(MAKE) --no-print-directory lint; \
	   nice -n 19 scripts/timed.sh elab $(MAKE) --no-print-directory elab) >build/ci/background.log 2>&1 & \
	  scripts/timed.sh test $(MAKE) --no-print-directory test; \
	  wait; \
	  cat build/ci/background.log; \
	  scripts/timed.sh mutants $(MAKE) --no-print-directory mutants; \
	  scripts/timed.sh mutant-proofs $(MAKE) --no-print-directory mutant-proofs JOBS=$(CI_PROOF_JOBS) \
	    >build/ci/mutant_proofs.log 2>&1 & \
	  scripts/timed.sh formal $(MAKE) --no-print-directory formal JOBS=$(CI_FORMAL_JOBS) >build/ci/formal.log 2>&1; \
	  wait; \
	  cat build/ci/mutant_proofs.log build/ci/formal.log; \
	  echo "time ci $$(($$(date +%s) - start)) s"; \
	  scripts/disk_use.sh peak build/ci/disk_peak
	@$(MAKE) --no-print-directory summary

summary:
	@scripts/summary.sh

# Synthesis and floorplan of each unit with the OpenROAD flow, then the report.
# The L2 slice and thb_top are run bottom-up by syn/top.sh: each unit they
# instantiate once, then the parent with the units as black boxes, timed with
# their models. thb_top takes the slice's own bottom-up result, so the default
# covers the whole block. Units run SYNTH_JOBS at a time (syn/slot.sh), each
# starting only with SYNTH_START_KB kB of memory available, and SYNTH_WRAP is
# put in front of every run. The target fails on a missing figure or a
# negative slack.
SYNTH_UNITS       ?= thb_top
SYNTH_TOP_UNITS   ?= thb_l1 thb_xbar thb_l2_slice thb_ras
SYNTH_SLICE_UNITS ?= thb_l2_adm thb_l2_tag thb_l2_trk thb_l2_dq thb_l2_slice_amo \
                     thb_l2_data thb_l2_out thb_meta thb_mif_core thb_l2_slice_err \
                     thb_l2_slice_maint thb_zcomp thb_zdecomp
SYNTH_WORK        ?= $(CURDIR)/build/synth
SYNTH_LIMIT       ?= 120
SYNTH_MAX_RSS     ?= 9000000
SYNTH_TOP_RUN     ?= 1
# One job for each two cores and each 6 GB of memory, at least one
SYNTH_JOBS        ?= $(shell awk -v cores=$$(nproc) '/^MemTotal:/ {jobs = int($$2 / 6000000); \
                       if (jobs > cores / 2) jobs = int(cores / 2); print (jobs < 1) ? 1 : jobs}' /proc/meminfo)
SYNTH_START_KB    ?= 5000000
SYNTH_WRAP        ?=
export SYNTH_LIMIT SYNTH_MAX_RSS SYNTH_TOP_RUN SYNTH_SLICE_UNITS SYNTH_JOBS SYNTH_START_KB \
  SYNTH_WRAP

SYNTH_FLAT := $(filter-out thb_top thb_l2_slice,$(SYNTH_UNITS))

.PHONY: synth synth-top synth-stat
synth:
	@mkdir -p $(SYNTH_WORK)
	@status=0; \
	  for unit in $(SYNTH_FLAT); do \
	    syn/slot.sh $(SYNTH_WORK)/slots $(SYNTH_JOBS) $(SYNTH_WRAP) \
	      syn/run_unit.sh $(SYNTH_WORK) $$unit 2_1_floorplan.odb || echo "FAIL synth $$unit" & \
	  done; \
	  wait; \
	  $(if $(SYNTH_FLAT),syn/report.sh $(SYNTH_WORK) $(SYNTH_FLAT) || status=1;) \
	  $(if $(filter thb_l2_slice,$(SYNTH_UNITS)),syn/top.sh $(SYNTH_WORK) thb_l2_slice \
	    $(SYNTH_SLICE_UNITS) > $(SYNTH_WORK)/thb_l2_slice.summary || status=1; \
	    cat $(SYNTH_WORK)/thb_l2_slice.summary;) \
	  $(if $(filter thb_top,$(SYNTH_UNITS)),syn/top.sh $(SYNTH_WORK) thb_top $(SYNTH_TOP_UNITS) || status=1;) \
	  exit $$status

synth-top:
	@$(MAKE) --no-print-directory synth SYNTH_UNITS=thb_top

# Layout of every unit to detailed route with the reduced sizes of
# syn/pnr_sizes.mk, the slice's and the top level's own logic as glue units,
# then the layout and gate-level checks (syn/pnr.sh)
PNR_UNITS    ?= $(SYNTH_SLICE_UNITS) thb_l2_slice_glue thb_l1 thb_xbar thb_ras thb_top_glue
PNR_WORK     ?= $(CURDIR)/build/pnr
# The detailed router of a unit of about 30,000 cells peaked at 7 to 9 GB,
# so one job runs for each two cores and each 10 GB of memory
PNR_JOBS     ?= $(shell awk -v cores=$$(nproc) '/^MemTotal:/ {jobs = int($$2 / 10000000); \
                  if (jobs > cores / 2) jobs = int(cores / 2); print (jobs < 1) ? 1 : jobs}' /proc/meminfo)
PNR_LIMIT    ?= 240
PNR_MAX_RSS  ?= 10000000
PNR_START_KB ?= 4000000
PNR_WRAP     ?=
export PNR_JOBS PNR_LIMIT PNR_MAX_RSS PNR_START_KB PNR_WRAP SYNTH_TOP_UNITS SYNTH_WORK

.PHONY: pnr pnr-check
pnr:
	@syn/pnr.sh $(PNR_WORK) $(PNR_UNITS)

# The checks alone, on units already routed in PNR_WORK
pnr-check:
	@syn/pnr_check.sh $(PNR_WORK) $(PNR_UNITS)

# Flop, multiplexer and adder bits per submodule, before technology mapping
synth-stat:
	@syn/stat.sh $(SYNTH_WORK) $(SYNTH_UNITS)

# Gate-level checks, outside CI: each unit netlist in GATE_WORK from X in
# Icarus, and one top-level run with the full-size netlist of GATE_TOP_UNIT
# from make synth in place of its RTL (syn/gate.sh)
GATE_WORK     ?= $(CURDIR)/build/pnr
GATE_UNITS    ?= $(SYNTH_SLICE_UNITS) thb_l2_slice_glue thb_l1 thb_xbar thb_ras thb_top_glue
GATE_TOP_WORK ?= $(SYNTH_WORK)
GATE_TOP_UNIT ?= thb_ras
GATE_TOP_RUN  ?= regs

.PHONY: gate
gate:
	@status=0; \
	  syn/gate.sh reset $(GATE_WORK) $(GATE_UNITS) || status=1; \
	  syn/gate.sh top $(GATE_TOP_WORK) $(GATE_TOP_UNIT) $(GATE_TOP_RUN) || status=1; \
	  exit $$status

clean:
	rm -rf build
