# Reedling-MBIST build and check targets

BUILDS      := default no_bira no_serial no_tap
BUILD_DIR   ?= build
JOBS        ?= $(shell nproc)
export TMPDIR := /tmp

# Block targets of each check. A block joins a check by adding its target to the list and
# giving the target a rule below.
LINT_TARGETS     := lint-mbist
ELAB_TARGETS     := elab-mbist
TEST_TARGETS     := test-mbist
COVERAGE_TARGETS := coverage-mbist
FORMAL_TARGETS   := formal-mbist
MUTANTS_TARGETS  := mutants-mbist

BLOCK_TARGETS := $(LINT_TARGETS) $(ELAB_TARGETS) $(TEST_TARGETS) $(COVERAGE_TARGETS) \
                 $(FORMAL_TARGETS) $(MUTANTS_TARGETS)

.PHONY: all lint elab test coverage formal mutants synth synth-pnr pnr clean $(BLOCK_TARGETS)

all: lint elab test

lint: $(LINT_TARGETS)
elab: $(ELAB_TARGETS)
test: $(TEST_TARGETS)
coverage: $(COVERAGE_TARGETS)
formal: $(FORMAL_TARGETS)
mutants: $(MUTANTS_TARGETS)

# Memory BIST
lint-mbist:
	@bash scripts/lint.sh $(BUILDS)

elab-mbist:
	@bash scripts/elab.sh $(BUILDS)

# Tests run on coverage builds, so that make coverage reuses their results
test-mbist:
	@python3 dv/run/run_tests.py --build-dir $(BUILD_DIR)/sim --jobs $(JOBS) --coverage

formal-mbist:
	@bash scripts/formal.sh

# Under make -j, coverage waits for a test run named on the same command line
coverage-mbist: | $(if $(filter test test-mbist,$(MAKECMDGOALS)),test-mbist)
	@python3 scripts/coverage.py --build-dir $(BUILD_DIR)/sim --jobs $(JOBS)

mutants-mbist:
	@python3 scripts/mutants.py run --build-dir $(BUILD_DIR)/mutants --jobs $(JOBS)

synth:
	@bash syn/synth.sh $(BUILD_DIR)/synth

synth-pnr:
	@bash syn/synth.sh $(BUILD_DIR)/synth_pnr pnr

pnr:
	@bash syn/pnr.sh $(BUILD_DIR)/pnr

clean:
	rm -rf $(BUILD_DIR)
