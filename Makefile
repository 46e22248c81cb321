# Spantik-PRF build and test

SHELL := /bin/bash
TEST ?= rand_stream
SEED ?= 11
UNIT ?=
BUILD := build
VERILATOR ?= verilator
VFLAGS := --binary --timing -j 0 --assert -Wno-fatal -Wno-lint -Wno-style -Wno-UNOPTFLAT \
          --x-assign unique --x-initial unique -O2 -CFLAGS -O1

UNITS := $(notdir $(wildcard dv/unit/spk_*))

.PHONY: test unit top lint elab clean

# Build one unit testbench from its file list and run it
unit:
	@test -n "$(UNIT)" || { echo "set UNIT=<unit>"; exit 2; }
	@mkdir -p $(BUILD)/unit_$(UNIT)
	$(VERILATOR) $(VFLAGS) -f dv/unit/$(UNIT)/tb.f --top-module tb_$(UNIT) \
	  --Mdir $(BUILD)/unit_$(UNIT) -o sim > $(BUILD)/unit_$(UNIT)/build.log 2>&1 || \
	  { tail -40 $(BUILD)/unit_$(UNIT)/build.log; exit 1; }
	$(BUILD)/unit_$(UNIT)/sim +SEED=$(SEED) +verilator+rand+reset+2 +verilator+seed+$(SEED)

clean:
	rm -rf $(BUILD)
