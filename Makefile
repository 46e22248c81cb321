# Spantik-PRF build and test

SHELL := /bin/bash
export TMPDIR := /tmp
TEST ?=
SEED ?= 11
UNIT ?=
PROG ?=
PROP ?=
BUILD := build
VERILATOR ?= verilator
VFLAGS := --binary --timing -j 4 --assert -Wno-fatal -Wno-lint -Wno-style -Wno-UNOPTFLAT \
          --x-assign unique --x-initial unique -O2 -CFLAGS -O1
LINT_FLAGS := --lint-only -Wall rtl/lint/verilator.vlt -f rtl/spk.f --top-module spk_top
CHECKERS := $(sort $(wildcard rtl/check/*.sv))
export VERILATOR VFLAGS

.PHONY: test sweep unit lint elab formal mutants coverage synth sta netsim pnr clean

# Run every unit test and every top-level test, or one top-level test
test:
	@python3 scripts/run_tests.py --test "$(TEST)" --seed "$(SEED)" --prog "$(PROG)"

# Run the top-level tests of dv/top/sweep.txt over their seed ranges (outside CI)
sweep:
	@JOBS=$${JOBS:-4} TEST_TIMEOUT=$${TEST_TIMEOUT:-900} \
	  python3 scripts/run_tests.py --list dv/top/sweep.txt

# Build one unit testbench from its file list and run it
unit:
	@test -n "$(UNIT)" || { echo "set UNIT=<unit>"; exit 2; }
	@mkdir -p $(BUILD)/unit_$(UNIT)
	$(VERILATOR) $(VFLAGS) -f dv/unit/$(UNIT)/tb.f --top-module tb_$(UNIT) \
	  --Mdir $(BUILD)/unit_$(UNIT) -o sim > $(BUILD)/unit_$(UNIT)/build.log 2>&1 || \
	  { tail -40 $(BUILD)/unit_$(UNIT)/build.log; exit 1; }
	$(BUILD)/unit_$(UNIT)/sim +SEED=$(SEED) +verilator+rand+reset+2 +verilator+seed+$(SEED)

# Run every test with coverage, then merge and report lines, branches and cover points
coverage:
	@rm -rf $(BUILD)/cov/dat $(BUILD)/cov/merged.*
	@start=$$SECONDS; \
	python3 scripts/run_tests.py --coverage $(BUILD)/cov; tests=$$?; \
	python3 scripts/coverage.py $(BUILD)/cov; report=$$?; \
	echo "coverage: $$((SECONDS - start)) s"; \
	test $$tests -eq 0 -a $$report -eq 0

# Lint the design alone, then with its checkers bound
lint:
	@mkdir -p $(BUILD)/lint
	@echo "lint: verilator -Wall, design"
	$(VERILATOR) $(LINT_FLAGS) --Mdir $(BUILD)/lint
	@echo "lint: slang, design"
	slang -q -Werror -f rtl/spk.f --top spk_top
	@echo "lint: verilator -Wall, design with checkers"
	$(VERILATOR) $(LINT_FLAGS) --Mdir $(BUILD)/lint $(CHECKERS)
	@echo "lint: slang, design with checkers"
	slang -q -Werror -f rtl/spk.f $(CHECKERS) --top spk_top
	@echo "lint: clean"

# Elaborate in Yosys and check for latches, loops and bad drivers
elab:
	@bash scripts/elab.sh

# Prove one formal property, or all of them, after a random run of the harnesses
formal:
	@bash dv/formal/run.sh $(PROP)

# Apply each drawn mutant to a copy of rtl/ and run its test
mutants:
	@python3 scripts/mutants.py

# Synthesize every unit alone, or the one named by UNIT, and time it (outside CI)
synth:
	@bash scripts/synth.sh $(UNIT)

# Link the unit netlists of make synth into spk_top and time the whole block (outside CI)
sta:
	@bash scripts/sta.sh

# Simulate the unit netlists inside spk_top on the top-level tests of TEST, then check
# each netlist, and the whole block when UNIT is empty, out of reset from X in Icarus (outside CI)
netsim:
	@TEST="$(or $(TEST),b2b_alu)" SEED=$(SEED) UNIT="$(UNIT)" bash scripts/netsim.sh

# Place and route one unit with the stock flow (outside CI)
pnr:
	@test -n "$(UNIT)" || { echo "set UNIT=<unit>"; exit 2; }
	@bash scripts/pnr.sh $(UNIT)

clean:
	rm -rf $(BUILD)
