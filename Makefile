# Lourdes-GNSS build and verification targets

BUILD ?= build
JOBS ?= $(shell nproc)
FULL_F := rtl/lgn_gnss_top.f
FULL_TOP := lgn_gnss_top
COMPACT_F := rtl/lgn_gnss_compact_top.f
COMPACT_TOP := lgn_gnss_compact_top

# make synth TOP=compact synthesizes the compact build, TOP=notch the notch
# filter pair of one band on its own, TOP=bank one correlator bank, and
# TOP=lgn_NAME any unit of the core on its own with its default parameters
TOP ?= full
ifeq ($(TOP),compact)
SYNTH_TOP := $(COMPACT_TOP)
SYNTH_F := $(COMPACT_F)
else ifeq ($(TOP),bank)
SYNTH_TOP := lgn_corr_bank
SYNTH_F := rtl/lgn_corr_bank.f
else ifeq ($(TOP),notch)
SYNTH_TOP := lgn_notch_pair
SYNTH_F := rtl/lgn_notch.f
else ifneq ($(filter lgn_%,$(TOP)),)
SYNTH_TOP := $(TOP)
SYNTH_F := rtl/lgn_core.f
else
SYNTH_TOP := $(FULL_TOP)
SYNTH_F := $(FULL_F)
endif

include tools/flow.mk

SEEDS ?= 100
CAMPAIGNS ?=

.PHONY: campaign all ci lint lint-verilator lint-slang test test-sim test-verilator test-long test-times elab formal mutants mutants-equiv coverage synth equiv equiv-routed pnr gates clean

all: lint test elab

# Every step at once, so that the short ones, the proofs and the mutants fill the
# cores around the long simulations. -k lets every step finish and report. Coverage
# merges the databases of the Verilator runs, so it follows test-verilator.
ci:
	$(MAKE) --no-print-directory -k -j8 --output-sync=target lint elab test-sim test-verilator coverage formal mutants

lint: lint-verilator lint-slang

lint-verilator:
	verilator --lint-only -Wall -Wno-DECLFILENAME --top-module $(FULL_TOP) -f $(FULL_F) rtl/lint_waivers.vlt
	verilator --lint-only -Wall -Wno-DECLFILENAME --top-module $(COMPACT_TOP) -f $(COMPACT_F) rtl/lint_waivers.vlt

# slang waivers: the packages also serve builds and units that leave some of
# their constants and types unused; unused_* variables are the deliberate sinks of unused
# bits; the AXI protection inputs are ignored by design and the aiding port is
# inactive until the aiding unit is built; each top leaves open the core's output
# ports that belong to the other build.
SLANG_WAIVERS := -Wno-unused-package-parameter -Wno-unused-package-typedef -Wno-unused-but-set-variable -Wno-unused-port -Wno-empty-output-connection

lint-slang:
	slang --top $(FULL_TOP) -f $(FULL_F) -Weverything $(SLANG_WAIVERS) -Werror --error-limit=50
	slang --top $(COMPACT_TOP) -f $(COMPACT_F) -Weverything $(SLANG_WAIVERS) -Werror --error-limit=50

# Both simulators at once, so the four-state runs overlap the long Verilator
# build of the top-level testbench
test:
	$(MAKE) --no-print-directory -j2 test-sim test-verilator

test-sim:
	$(TEST_SIM)

test-verilator:
	$(TEST_VERILATOR)

# Keeps the run time of each test of the last runs, by which the runner orders them
test-times:
	$(TEST_TIMES)

# Not part of ci: the full 20 ms acquisition at the top level
test-long:
	$(TEST_LONG)

elab:
	$(ELAB)

# The SymbiYosys proofs of dv/formal at small sizes
formal:
	dv/formal/run_formal.sh $(BUILD)/formal

mutants:
	$(MUTANTS)

# Not part of ci: proves the eqy rows of the mutant table equivalent
mutants-equiv:
	$(MUTANTS_EQUIV)

# Line, branch and cover point coverage of rtl/ from the Verilator runs
coverage: test-verilator
	$(COVERAGE_RUN)

synth:
	$(SYNTH)

# Not part of ci: proves unit netlists equivalent to the RTL
equiv:
	$(EQUIV)

# Not part of ci: lays out one unit (UNIT=bank) or every unit of syn/units.txt
pnr:
	$(PNR)

# Not part of ci: proves the routed netlists of make pnr equivalent to the RTL
equiv-routed:
	$(EQUIV_ROUTED)

# Not part of ci: the compact build's netlist in a top-level test and out of reset from X
gates:
	$(GATES)

clean:
	rm -rf $(BUILD)

# Not part of ci: the Monte Carlo campaigns of the adaptive channel model, with the
# results in $(BUILD)/campaign. CAMPAIGNS names some of them, SEEDS sets the seeds of a run.
campaign:
	dv/campaign/run_campaign.sh $(BUILD) $(JOBS) $(SEEDS) $(CAMPAIGNS)
