# Reedling-MBIST build and check targets

BUILDS       := default no_bira no_serial no_tap
LBIST_BUILDS := lbist_default lbist_no_tdr lbist_wide
BUILD_DIR   ?= build
JOBS        ?= $(shell nproc)
export TMPDIR := /tmp

# A test target's output goes through tee, so a pipe must fail when its first command fails
SHELL       := bash
.SHELLFLAGS := -o pipefail -c

# Block targets of each check. A block joins a check by adding its target to the list and
# giving the target a rule below.
LINT_TARGETS     := lint-mbist lint-lbist
ELAB_TARGETS     := elab-mbist elab-lbist
TEST_TARGETS     := test-mbist test-lbist
COVERAGE_TARGETS := coverage-mbist
FORMAL_TARGETS   := formal-mbist
MUTANTS_TARGETS  := mutants-mbist mutants-lbist

BLOCK_TARGETS := $(LINT_TARGETS) $(ELAB_TARGETS) $(TEST_TARGETS) $(COVERAGE_TARGETS) \
                 $(FORMAL_TARGETS) $(MUTANTS_TARGETS)

# Logic BIST units whose mutant rows run, those whose own tests pass and whose rows are all
# killed or waived. The rows of lbist_ctrl wait for a test of row 53, and those of lbist_occ
# for a test of row 61 (see Known issues).
LBIST_MUTANT_UNITS := lbist_access lbist_prpg lbist_compact

.PHONY: all lint elab test coverage formal mutants synth synth-pnr synth-lbist pnr clean \
        $(BLOCK_TARGETS)

all: lint elab test

lint: $(LINT_TARGETS)
elab: $(ELAB_TARGETS)
coverage: $(COVERAGE_TARGETS)
formal: $(FORMAL_TARGETS)
mutants: $(MUTANTS_TARGETS)

# Add up the closing counts of the block test runs
test: $(TEST_TARGETS)
	@tail -q -n 1 $(TEST_TARGETS:%=$(BUILD_DIR)/%.log) | awk \
	  '$$2 == "passed," && $$4 ~ /^failed/ { passed += $$1; failed += $$3; blocks++ } \
	  END { if (blocks != $(words $(TEST_TARGETS))) { print "test: a block run gave no count"; exit 1 } \
	  printf "test: %d passed, %d failed\n", passed, failed }'

# Memory BIST
lint-mbist:
	@bash scripts/lint.sh $(BUILDS)

elab-mbist:
	@bash scripts/elab.sh $(BUILDS)

# Tests run on coverage builds, so that make coverage reuses their results
test-mbist:
	@mkdir -p $(BUILD_DIR)
	@python3 dv/run/run_tests.py --build-dir $(BUILD_DIR)/sim --jobs $(JOBS) --coverage \
	  | tee $(BUILD_DIR)/test-mbist.log

formal-mbist:
	@bash scripts/formal.sh

# Under make -j, coverage waits for a test run named on the same command line
coverage-mbist: | $(if $(filter test test-mbist,$(MAKECMDGOALS)),test-mbist)
	@python3 scripts/coverage.py --build-dir $(BUILD_DIR)/sim --jobs $(JOBS)

mutants-mbist:
	@python3 scripts/mutants.py run --build-dir $(BUILD_DIR)/mutants --jobs $(JOBS)

# Logic BIST
lint-lbist:
	@bash scripts/lint.sh $(LBIST_BUILDS)

elab-lbist:
	@bash scripts/elab.sh $(LBIST_BUILDS)

test-lbist:
	@mkdir -p $(BUILD_DIR)
	@python3 dv/lbist/run/run_lbist.py --build-dir $(BUILD_DIR)/lbist --jobs $(JOBS) \
	  | tee $(BUILD_DIR)/test-lbist.log

mutants-lbist:
	@python3 scripts/mutants.py run --block lbist --units $(LBIST_MUTANT_UNITS) \
	  --build-dir $(BUILD_DIR)/mutants_lbist --jobs $(JOBS)

synth:
	@bash syn/synth.sh $(BUILD_DIR)/synth

synth-pnr:
	@bash syn/synth.sh $(BUILD_DIR)/synth_pnr pnr

synth-lbist:
	@bash syn/synth.sh $(BUILD_DIR)/synth_lbist lbist

pnr:
	@bash syn/pnr.sh $(BUILD_DIR)/pnr

clean:
	rm -rf $(BUILD_DIR)
