# Chalcocite-L2 build and test targets

SHELL       := /bin/bash
BUILD       := build
TOP         := cl2_top
FILELIST    := rtl/cl2.f
NPROC       := $(shell nproc 2>/dev/null || echo 2)
MUTANT_JOBS := $(NPROC)
FORMAL_JOBS := $(NPROC)

# Shipped builds: the default build and every option left out
BUILD_DEFAULT := -GBANKS=4 -GSETS=512
BUILD_MIN     := -GBANKS=4 -GSETS=512 -GHAS_PREFETCH=0 -GHAS_ATOMICS=0 \
                 -GHAS_IO=0 -GHAS_ECC=0 -GHAS_COUNTERS=0
SLANG_DEFAULT := -G BANKS=4 -G SETS=512
SLANG_MIN     := -G BANKS=4 -G SETS=512 -G HAS_PREFETCH=0 -G HAS_ATOMICS=0 \
                 -G HAS_IO=0 -G HAS_ECC=0 -G HAS_COUNTERS=0

.PHONY: all lint test elab model mutants synth place pnr gatesim clean

all: lint test elab

# LINT
lint:
	verilator --lint-only -Wall -Irtl/include -f $(FILELIST) \
	  --top-module $(TOP) $(BUILD_DEFAULT)
	verilator --lint-only -Wall -Irtl/include -f $(FILELIST) \
	  --top-module $(TOP) $(BUILD_MIN)
	slang --quiet -Irtl/include -f $(FILELIST) --top $(TOP) $(SLANG_DEFAULT)
	slang --quiet -Irtl/include -f $(FILELIST) --top $(TOP) $(SLANG_MIN)

# TEST
test:
	python3 scripts/run_tests.py --coverage --jobs $(NPROC) dv

# ELABORATION CHECKS
elab:
	bash scripts/elab.sh "$(SLANG_DEFAULT)"
	bash scripts/elab.sh "$(SLANG_MIN)"

# PROTOCOL MODELS (outside CI)
model:
	command -v rumur >/dev/null || (apt-get update && apt-get install -y rumur)
	bash model/run.sh

# MUTANTS
mutants:
	python3 scripts/mutants.py run --jobs $(MUTANT_JOBS)

# COVERAGE AND FORMAL
.PHONY: coverage formal

coverage:
	python3 scripts/coverage.py --jobs $(NPROC)

formal:
	python3 scripts/formal.py --jobs $(FORMAL_JOBS)

# SYNTHESIS AND LAYOUT (outside CI)
# Flow jobs take several GiB each, so run one at a time. UNITS names a
# subset of the units, for example UNITS=cl2_xbar, each synthesized and
# timed alone or laid out alone.
synth pnr:
	bash syn/flow.sh $@ $(UNITS)

place gatesim:
	bash syn/flow.sh $@

clean:
	rm -rf $(BUILD)
