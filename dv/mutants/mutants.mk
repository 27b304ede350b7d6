include tools/mutants.mk

MUTANTS_TABLE ?= dv/mutants/mutants.tsv
MUTANTS_UNITS ?= dv/mutants/units.list
MUTANTS_ARGS ?=

.PHONY: mutants mutants-draw mutants-equiv

# mutants of the units whose own tests pass
mutants:
	SIM="$(SIM)" SIM_FLAGS="$(SIM_FLAGS)" SIM_TEST=$(SIM_TEST) JOBS=$(JOBS) TEST_TIMEOUT=$(MUTANTS_TIMEOUT) \
	  MUTANT_LOG_NO_BUILD='$(MUTANT_LOG_NO_BUILD)' MUTANT_LOG_TIMEOUT='$(MUTANT_LOG_TIMEOUT)' \
	  dv/mutants/run.sh -t $(MUTANTS_TABLE) $(or $(MUTANTS_ARGS),-l $(MUTANTS_UNITS))

# new rows: make mutants-draw UNIT=lane SEED=5 N_CONTROL=3 N_DATA=3 FILES="rtl/zq_lane.sv ..."
mutants-draw:
	dv/mutants/draw.sh -t $(MUTANTS_TABLE) -s $(SEED) -c $(N_CONTROL) -d $(N_DATA) $(if $(TEST),-T $(TEST)) \
	  $(UNIT) $(FILES)

# proofs of the mutants recorded as equivalent
mutants-equiv:
	for proof in dv/mutants/equiv/*.sby; do \
	  sby -f -d build/equiv/$$(basename $$proof .sby) $$proof || exit 1; \
	done
