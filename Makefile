# Uckfield-MIN build and check targets

SHELL := /bin/bash
PYTHON ?= python3
VERILATOR ?= verilator
NUM_PORTS ?= 64
export TMPDIR ?= /tmp

# Verilator's C++ goes through ccache where it is installed. A mutant changes one module,
# so its copy under build/mutants recompiles only the files of that module. The runners
# name the sources relative to the build folder and the base folder is this tree, so the
# copies' objects hash like the original's.
ifneq ($(shell command -v ccache),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(CURDIR)/build/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

RTL_FILES := $(shell grep -v '^\s*\(#\|$$\)' rtl/uk_min.f)
SVA_FILES := $(shell grep -v '^\s*\(#\|$$\)' dv/sva/sva.f)
LOCKSTEP_FILES := $(shell grep -v '^\s*\(#\|$$\)' rtl/lockstep/uk_lockstep.f)

.PHONY: all setup lint lint-verilator lint-slang elab test test-top test-units test-lockstep coverage formal formal-deep model mutants mutants-draw synth pnr clean

all: lint elab test

# PYTHON PACKAGES
setup:
	$(PYTHON) -m pip install --quiet -r dv/requirements.txt

# LINT
lint: lint-verilator lint-slang

# Verilator lints the whole block at 8 ports and every unit on its own at 64. The whole
# block at 64 ports took about 260 s on one thread, 140 s of it in the fabric's 224
# inlined boxes, and the 64-port connections between units are checked by slang below.
LINT_UNITS := uk_box uk_ni_tx uk_ni_rx uk_fault_mgr uk_part_ctl uk_csr

lint-verilator:
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM +define+UK_NUM_PORTS=8 --top-module uk_min $(RTL_FILES)
	for unit in $(LINT_UNITS); do \
	  $(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM +define+UK_NUM_PORTS=$(NUM_PORTS) --top-module $$unit $(RTL_FILES) || exit 1; \
	done
	$(VERILATOR) --lint-only -Wall --top-module uk_lockstep $(LOCKSTEP_FILES)

# slang waivers, each for a pattern the RTL uses on purpose:
#   unused              package items are shared by units that each use only some
#   sign-compare, sign-conversion, bitwise-op-mismatch
#                       int loop indices compared with or cast to unsigned vectors; every
#                       index is non-negative
#   useless-cast        sized casts kept to show the width at the point of use
#   case-redundant-default, case-enum-explicit
#                       unique case statements keep a default arm for unreachable codes
SLANG_WAIVERS := -Wno-unused -Wno-sign-compare -Wno-sign-conversion -Wno-bitwise-op-mismatch \
	-Wno-useless-cast -Wno-case-redundant-default -Wno-case-enum-explicit

lint-slang:
	slang --quiet -Weverything $(SLANG_WAIVERS) -Werror -DUK_NUM_PORTS=$(NUM_PORTS) --top uk_min $(RTL_FILES)
	slang --quiet -Weverything $(SLANG_WAIVERS) -Werror -DUK_NUM_PORTS=8 --top uk_min $(RTL_FILES)
	slang --quiet -Weverything $(SLANG_WAIVERS) -Werror --top uk_lockstep $(LOCKSTEP_FILES)

# ELABORATION
# The design is flattened so that loops through several units are found. At 64 ports the
# read alone takes about 8 minutes and 5 GB, so CI elaborates the same RTL at 8 ports;
# `make elab ELAB_PORTS=64` runs the full size.
ELAB_PORTS ?= 8

elab:
	mkdir -p build/elab
	yosys -q -l build/elab/yosys.log -p 'read_slang -DUK_NUM_PORTS=$(ELAB_PORTS) --top uk_min $(RTL_FILES); hierarchy -check -top uk_min; proc; flatten; opt_clean; check -assert -noinit; select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr'
	@echo "elab: no latch, loop, undriven or multiply driven net at $(ELAB_PORTS) ports"
	yosys -q -l build/elab/yosys_lockstep.log -p 'read_slang --top uk_lockstep $(LOCKSTEP_FILES); hierarchy -check -top uk_lockstep; proc; flatten; opt_clean; check -assert -noinit; select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr'
	@echo "elab: no latch, loop, undriven or multiply driven net in uk_lockstep"

# SIMULATION
# The test build is instrumented for coverage, so one build serves make test and make
# coverage (costs in doc/verification.rst).
test:
	$(PYTHON) dv/run_tests.py --coverage

test-units:
	$(PYTHON) dv/unit/run_units.py

# The lockstep controller alone: its model checks and top-level tests
test-lockstep:
	$(PYTHON) dv/lockstep/run_tests.py

# COVERAGE
# Runs the suite with coverage, then merges and checks the data. COVERAGE_REUSE=1 takes
# the data of the make test just run instead.
coverage:
	@status=0; \
	if [ -z "$(COVERAGE_REUSE)" ]; then $(PYTHON) dv/run_tests.py --coverage || status=1; fi; \
	$(PYTHON) dv/coverage/report.py || status=1; \
	exit $$status

# FORMAL
# SymbiYosys proofs on one box and on the fabric at 8 ports (dv/formal), in two lanes for
# two cores. Every task must end in PASS, so a counterexample, an undecided proof, an
# error or a missing tool fails the target. Run folders and logs are kept in build/formal.
# The RTL file lists of the tasks are dv/formal/uk_box_rtl.f and uk_fabric_rtl.f.
FORMAL_LANES := "uk_fabric:links uk_fabric:bmc uk_fabric:order uk_fabric:reach" "uk_box:credits uk_box:delivery uk_box:contract uk_box:watch uk_box:reach uk_fabric:switch uk_fabric:path uk_fabric:pathreach"

formal:
	rm -rf build/formal && mkdir -p build/formal
	cd dv/formal && pids=(); \
	for lane in $(FORMAL_LANES); do \
	  ( failed=0; \
	    for entry in $$lane; do \
	      file=$${entry%%:*}; task=$${entry##*:}; run=$(CURDIR)/build/formal/$${file}_$$task; \
	      TIMEFORMAT="%U %S"; \
	      { time sby -f $$file.sby $$task -d $$run > $$run.log 2>&1; } 2> $$run.cpu \
	        || { echo "formal: $$entry did not pass"; failed=1; }; \
	      grep -h "DONE" $$run.log || echo "formal: $$entry gave no result"; \
	      echo "formal: $$entry $$(awk '{printf "%.0f", $$1 + $$2}' $$run.cpu) s CPU"; \
	    done; exit $$failed ) & \
	  pids+=($$!); \
	done; \
	failed=0; for pid in $${pids[@]}; do wait $$pid || failed=1; done; exit $$failed

# OUTSIDE CI
# Deeper runs of the concrete fabric tasks, each on one core, one after another
FORMAL_DEEP := uk_fabric:heads uk_fabric:pairorder uk_fabric:pathdeep uk_fabric:pathsame uk_fabric:bmcdeep \
	uk_fabric:orderdeep

formal-deep:
	rm -rf build/formal-deep && mkdir -p build/formal-deep
	cd dv/formal && failed=0; \
	for entry in $(FORMAL_DEEP); do \
	  file=$${entry%%:*}; task=$${entry##*:}; run=$(CURDIR)/build/formal-deep/$${file}_$$task; \
	  sby -f $$file.sby $$task -d $$run > $$run.log 2>&1 \
	    || { echo "formal-deep: $$entry did not pass"; failed=1; }; \
	  grep -h "DONE" $$run.log || echo "formal-deep: $$entry gave no result"; \
	done; exit $$failed

model:
	bash dv/protocol/run_models.sh

mutants-draw:
	$(PYTHON) dv/mutants/draw.py

mutants:
	$(PYTHON) dv/mutants/run.py

# OpenROAD flow on IHP SG13G2, unit by unit from syn/config.mk and syn/uk_min.sdc (about
# an hour); the whole block as one netlist was estimated at over ten hours.
synth:
	status=0; \
	bash syn/synth_units.sh || status=1; \
	bash syn/synth.sh UNIT=uk_lockstep || status=1; \
	bash syn/summary.sh || status=1; \
	exit $$status

# The lockstep block in one run, from syn/lockstep/config.mk and uk_lockstep.sdc
.PHONY: synth-lockstep
synth-lockstep:
	bash syn/synth.sh UNIT=uk_lockstep && bash syn/summary.sh

# Layout of every unit through the whole OpenROAD flow, several runs side by side
# (syn/pnr.sh). Units over 40,000 cells at 64 ports run at 16, and the fabric at 16 takes
# one hardened box as a block. The netlists of the block at 8 ports and of the lockstep
# block are then simulated in Icarus.
pnr:
	PYTHON=$(PYTHON) bash syn/pnr.sh

clean:
	rm -rf build
