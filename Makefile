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
TOPS       := $(shell sed 's/#.*//' $(TOPS_FILE) | awk 'NF {print $$2}')
top_list    = $$(awk -v t=$(1) '$$2 == t {print $$1}' $(TOPS_FILE))
SV_FILES    = $(shell git ls-files -co --exclude-standard -- '*.sv' '*.svh')

# Simulation build flags. Lint runs separately with -Wall on the RTL only.
SIM_FLAGS  := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
              --x-assign unique --x-initial unique -j $(JOBS) \
              -CFLAGS "-O1" --output-split 20000

.PHONY: regs-check sw-check synth pnr pnr-gate
.PHONY: all lint lint-verilator lint-slang format-check format test build elab formal clean

all: lint test elab

# The parts of lint, and each top within a part, run in parallel; each part's output stays together.
lint:
	@$(MAKE) -s -O -j $(JOBS) lint-verilator lint-slang format-check regs-check sw-check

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

lint-verilator: $(addprefix lint-verilator-,$(TOPS))
lint-verilator-%:
	@echo "verilator -Wall: $*"
	@$(VERILATOR) --lint-only -Wall lint/verilator.vlt -f $(call top_list,$*) --top-module $*

lint-slang: $(addprefix lint-slang-,$(TOPS))
lint-slang-%:
	@echo "slang: $*"
	@$(SLANG) -q $$(sed 's/#.*//' lint/slang.flags) -f $(call top_list,$*) --top $*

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

# Each top elaborates in parallel.
elab:
	@$(MAKE) -s -O -j $(JOBS) $(addprefix elab-,$(TOPS))

elab-%:
	@mkdir -p build/elab && echo "yosys elab: $*"
	@$(YOSYS) -q -l build/elab/$*.log -p "read_slang -f $(call top_list,$*) --top $*; \
	  hierarchy -check -top $*; proc; flatten; opt_clean; check -assert; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr" \
	  || { echo "elab failed: $* (build/elab/$*.log)"; exit 1; }

formal:
	@bash dv/scripts/run_formal.sh

# make synth: every distinct server-mesh unit synthesized for ASAP7 and timed at the slow corner
synth:
	@bash syn/synth.sh

# make pnr [UNITS=...]: layout of the edge-pair units with the OpenROAD flow (one at a time),
# checked for routing, DRC and setup and hold slack at both corners, then the gate-level reset
# check of the synthesized edge-pair netlist in Icarus (make pnr-gate alone); outside the CI run.
UNITS ?= qos regblock router adapter adapter_sync tgt_ni ini_ni
pnr:
	@status=0; bash syn/pnr.sh $(UNITS) || status=1; bash syn/pnr_gate.sh || status=1; \
	  exit $$status

pnr-gate:
	@bash syn/pnr_gate.sh

clean:
	rm -rf build
