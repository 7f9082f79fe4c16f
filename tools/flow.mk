# Tool commands of the flow: simulator, elaboration check and synthesis.

# The top-level lists go first, because their builds and runs are the longest
TEST_LISTS ?= dv/tests/top.list $(filter-out dv/tests/top.list,$(sort $(wildcard dv/tests/*.list)))
VL_LISTS ?= dv/tests/top.vlist $(filter-out dv/tests/top.vlist,$(sort $(wildcard dv/tests/*.vlist)))

TEST_SIM = tools/run_tests.sh poppy $(BUILD)/poppy $(JOBS) $(TEST_LISTS)
TEST_VERILATOR = tools/run_tests.sh verilator $(BUILD)/verilator $(JOBS) $(VL_LISTS)

ELAB = gatesyn lint --top $(FULL_TOP) --rules chip --no-latches -f $(FULL_F)

SYNTH = tools/synth.sh $(BUILD)/synth
# Unit netlists against the RTL, outside CI
EQCHECK = tools/eqcheck.sh $(BUILD)/eqcheck

MUTANTS = tools/run_mutants.sh $(BUILD)/mutants $(JOBS)
# The equivalence proofs of the eqy rows take up to half an hour, outside CI
MUTANTS_EQUIV = tools/run_mutants.sh $(BUILD)/mutants-equiv $(JOBS) equiv

# Tests too long for the CI run
LONG_LISTS ?= $(sort $(wildcard dv/tests/long/*.list))
TEST_LONG = tools/run_tests.sh poppy $(BUILD)/poppy-long $(JOBS) $(LONG_LISTS)
