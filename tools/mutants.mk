# mutants: how the log of a failed test run tells a build error and the wall-clock limit from a kill
MUTANT_LOG_NO_BUILD := ^[^[:space:]]+:[0-9]+: error:
MUTANT_LOG_TIMEOUT := ^timeout after [0-9.]+ s$$
MUTANTS_TIMEOUT ?= 300
