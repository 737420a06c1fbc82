# Basalt-NoC build entry points. CI runs: make lint test elab
SHELL      := /bin/bash
JOBS       ?= $(shell nproc)
VERILATOR  ?= verilator
YOSYS      ?= yosys
SLANG      ?= slang
VERIBLE    ?= verible-verilog-format
export TMPDIR := /tmp

# Shipped tops for lint and elab: "<file list> <top module>" per line.
TOPS_FILE  := lint/tops.list
SV_FILES    = $(shell git ls-files -co --exclude-standard -- '*.sv' '*.svh')

# Simulation build flags. Lint runs separately with -Wall on the RTL only.
SIM_FLAGS  := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
              --x-assign unique --x-initial unique -j $(JOBS) \
              -CFLAGS "-O1" --output-split 20000

.PHONY: regs-check sw-check synth
.PHONY: all lint lint-verilator lint-slang format-check format test build elab formal clean

all: lint test elab

lint: lint-verilator lint-slang format-check regs-check sw-check

# The register package, C header and register table must match their generator's output.
regs-check:
	@rm -rf build/regs && mkdir -p build/regs && python3 sw/gen_regs.py build/regs
	@for f in rtl/regs/bsn_regs_pkg.sv sw/bsn_regs.h doc/registers_table.rst; do \
	  diff -u $$f build/regs/$$f || { echo "regs-check: $$f is stale: run python3 sw/gen_regs.py"; \
	  exit 1; }; done; echo "regs-check: generated register files up to date"

# The driver compiles cleanly as C99.
sw-check:
	@mkdir -p build/sw && gcc -std=c99 -Wall -Wextra -Werror -pedantic -c sw/bsn_driver.c \
	  -o build/sw/bsn_driver.o && echo "sw-check: driver compiles"

lint-verilator:
	@set -e; grep -v '^#' $(TOPS_FILE) | while read -r f t; do \
	  [ -n "$$f" ] || continue; \
	  echo "verilator -Wall: $$t"; \
	  $(VERILATOR) --lint-only -Wall lint/verilator.vlt -f $$f --top-module $$t; \
	done

lint-slang:
	@set -e; grep -v '^#' $(TOPS_FILE) | while read -r f t; do \
	  [ -n "$$f" ] || continue; \
	  echo "slang: $$t"; \
	  $(SLANG) -q $$(cat lint/slang.flags | sed 's/#.*//') -f $$f --top $$t; \
	done

format-check:
	@echo "verible format check: $(words $(SV_FILES)) files"
	@$(VERIBLE) --flagfile=lint/verible-format.flags --inplace --verify $(SV_FILES)

format:
	@$(VERIBLE) --flagfile=lint/verible-format.flags --inplace $(SV_FILES)

# make build B=<build>: one Verilator simulation build from dv/builds/<build>.f
build:
	@test -n "$(B)" || { echo "usage: make build B=<build>"; exit 2; }
	@mkdir -p build/$(B)
	$(VERILATOR) $(SIM_FLAGS) -f dv/builds/$(B).f --Mdir build/$(B) -o sim

# make test [LIST=<area>]: every test of every list, or of one list
test:
	@bash dv/scripts/run_tests.sh $(LIST)

elab:
	@set -e; mkdir -p build/elab; grep -v '^#' $(TOPS_FILE) | while read -r f t; do \
	  [ -n "$$f" ] || continue; \
	  echo "yosys elab: $$t"; \
	  $(YOSYS) -q -l build/elab/$$t.log -p "read_slang -f $$f --top $$t; \
	    hierarchy -check -top $$t; proc; flatten; opt_clean; check -assert; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr" \
	    || { echo "elab failed: $$t (build/elab/$$t.log)"; exit 1; }; \
	done

formal:
	@bash dv/scripts/run_formal.sh

# make synth: every distinct server-mesh unit synthesized for ASAP7 and timed at the slow corner
synth:
	@bash syn/synth.sh

clean:
	rm -rf build
