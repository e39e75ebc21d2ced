# Reedling-MBIST build and check targets

BUILDS      := default no_bira no_serial no_tap
BUILD_DIR   ?= build
JOBS        ?= $(shell nproc)
export TMPDIR := /tmp

.PHONY: all lint test elab formal coverage mutants synth synth-pnr pnr clean

all: lint elab test

lint:
	@bash scripts/lint.sh $(BUILDS)

elab:
	@bash scripts/elab.sh $(BUILDS)

# Tests run on coverage builds, so that make coverage reuses their results
test:
	@python3 dv/run/run_tests.py --build-dir $(BUILD_DIR)/sim --jobs $(JOBS) --coverage

formal:
	@bash scripts/formal.sh

# Under make -j, coverage waits for a test run named on the same command line
coverage: | $(filter test,$(MAKECMDGOALS))
	@python3 scripts/coverage.py --build-dir $(BUILD_DIR)/sim --jobs $(JOBS)

mutants:
	@python3 scripts/mutants.py run --build-dir $(BUILD_DIR)/mutants --jobs $(JOBS)

synth:
	@bash syn/synth.sh $(BUILD_DIR)/synth

synth-pnr:
	@bash syn/synth.sh $(BUILD_DIR)/synth_pnr pnr

pnr:
	@bash syn/pnr.sh $(BUILD_DIR)/pnr

clean:
	rm -rf $(BUILD_DIR)
