BUILD ?= build
export BUILD

# random recovery stress (make stress), outside CI
FIRST ?= 10000
COUNT ?= 100
LANES ?= 8 128
JOBS ?= 3
TIMEOUT ?=

.PHONY: all lint test elab formal coverage mutants accept stress synth pnr gate clean

all: lint elab test

lint:
	+@scripts/lint.sh | scripts/tally.sh

elab:
	+@scripts/elab.sh | scripts/tally.sh

test:
	+@scripts/test.sh | scripts/tally.sh

formal:
	+@scripts/formal.sh | scripts/tally.sh

coverage:
	+@scripts/coverage.sh | scripts/tally.sh

mutants:
	+@scripts/mutants/run.sh | scripts/tally.sh

accept:
	+@dv/top/top_lanes128/run_full.sh | scripts/tally.sh

stress:
	+@FIRST=$(FIRST) COUNT=$(COUNT) LANES="$(LANES)" JOBS=$(JOBS) TIMEOUT=$(TIMEOUT) scripts/stress.sh | scripts/tally.sh

synth:
	@syn/run_synth.sh

pnr:
	@syn/run_pnr.sh

gate:
	@scripts/gate.sh

clean:
	rm -rf $(BUILD)
