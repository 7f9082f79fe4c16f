# Lourdes-GNSS build and verification targets

BUILD ?= build
JOBS ?= $(shell nproc)
FULL_F := rtl/lgn_gnss_top.f
FULL_TOP := lgn_gnss_top

include tools/flow.mk

.PHONY: all ci lint lint-verilator lint-slang test test-sim test-verilator test-long elab mutants mutants-equiv synth eqcheck clean

all: lint test elab

ci: lint elab test mutants

lint: lint-verilator lint-slang

lint-verilator:
	verilator --lint-only -Wall -Wno-DECLFILENAME --top-module $(FULL_TOP) -f $(FULL_F) rtl/lint_waivers.vlt

# slang waivers: the packages also serve builds and units that leave some of
# their constants and types unused; unused_* variables are the deliberate sinks of unused
# bits; the AXI protection inputs are ignored by design and the aiding port is
# inactive until the aiding unit is built.
SLANG_WAIVERS := -Wno-unused-package-parameter -Wno-unused-package-typedef -Wno-unused-but-set-variable -Wno-unused-port

lint-slang:
	slang --top $(FULL_TOP) -f $(FULL_F) -Weverything $(SLANG_WAIVERS) -Werror --error-limit=50

# Both simulators at once, so the four-state runs overlap the long Verilator
# build of the top-level testbench
test:
	$(MAKE) --no-print-directory -j2 test-sim test-verilator

test-sim:
	$(TEST_SIM)

test-verilator:
	$(TEST_VERILATOR)

# Not part of ci: the full 20 ms acquisition at the top level
test-long:
	$(TEST_LONG)

elab:
	$(ELAB)

mutants:
	$(MUTANTS)

# Not part of ci: proves the eqy rows of the mutant table equivalent
mutants-equiv:
	$(MUTANTS_EQUIV)

synth:
	$(SYNTH)

# Not part of ci: proves unit netlists equivalent to the RTL
eqcheck:
	$(EQCHECK)

clean:
	rm -rf $(BUILD)
