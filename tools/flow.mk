# Tool commands of the flow: simulator, elaboration check and synthesis.

# The top-level lists go first, because their builds and runs are the longest
TEST_LISTS ?= dv/tests/top.list $(filter-out dv/tests/top.list,$(sort $(wildcard dv/tests/*.list)))
VL_LISTS ?= dv/tests/top.vlist $(filter-out dv/tests/top.vlist,$(sort $(wildcard dv/tests/*.vlist)))

TEST_SIM = tools/run_tests.sh poppy $(BUILD)/poppy $(JOBS) $(TEST_LISTS)
TEST_VERILATOR = tools/run_tests.sh verilator $(BUILD)/verilator $(JOBS) $(VL_LISTS)

# Run times of the last runs into dv/tests/times.txt, a later time of a test
# replacing the one kept there
TIMES_FILE := dv/tests/times.txt
TEST_TIMES = { echo "\# Seconds per test in each simulator, written by make test-times from the last runs."; \
  echo "\# The test runner starts the longest tests first."; \
  cat /dev/null $(wildcard $(TIMES_FILE)) $(wildcard $(BUILD)/poppy/times.txt $(BUILD)/verilator/times.txt) | \
  awk '!/^\#/ { seconds[$$1 " " $$2] = $$3 } END { for (key in seconds) print key, seconds[key] }' | sort; } > $(TIMES_FILE).new && \
  mv $(TIMES_FILE).new $(TIMES_FILE)

# Both builds, each from its own top and file list
elab_build = gatesyn lint --top $(1) --rules chip --no-latches -f $(2)
ELAB = $(call elab_build,$(FULL_TOP),$(FULL_F)) && $(call elab_build,$(COMPACT_TOP),$(COMPACT_F))

SYNTH = tools/synth.sh $(BUILD)/synth-$(SYNTH_TOP) $(SYNTH_TOP) $(SYNTH_F)
# Unit netlists against the RTL, outside CI, every unit or those of UNIT
EQUIV = tools/eqcheck.sh $(BUILD)/equiv $(UNIT)

# Layout with laypnr under the OpenROAD flow, one unit or all, outside CI
PNR_UNITS = $(or $(UNIT),$(shell awk '!/^\#/ && NF { print $$1 }' syn/units.txt))
PNR = status=0; for unit in $(PNR_UNITS); do tools/pnr.sh $(BUILD)/pnr $$unit || status=1; done; exit $$status
EQUIV_ROUTED = tools/eqcheck.sh --routed $(BUILD)/pnr $(BUILD)/equiv-routed $(UNIT)

# The compact build's netlist in the simulator, outside CI
GATES = tools/gates.sh $(BUILD)/gates

MUTANTS = tools/run_mutants.sh $(BUILD)/mutants $(JOBS)
# The equivalence proofs of the eqy rows take up to half an hour, outside CI
MUTANTS_EQUIV = tools/run_mutants.sh $(BUILD)/mutants-equiv $(JOBS) equiv

# Tests too long for the CI run
LONG_LISTS ?= $(sort $(wildcard dv/tests/long/*.list))
TEST_LONG = tools/run_tests.sh poppy $(BUILD)/poppy-long $(JOBS) $(LONG_LISTS)

# Line, branch and cover point coverage of rtl/ from the databases of the Verilator runs
COVERAGE_RUN = tools/run_coverage.sh $(BUILD)/verilator dv/tests/coverage_exclusions.txt
