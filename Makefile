# Mealworm-FTL build

SHELL      := /bin/bash
VERILATOR  ?= verilator
SLANG      ?= slang
YOSYS      ?= yosys
BUILD      ?= build
JOBS       ?= $(shell nproc)

RTL_F      := rtl/mw.f
COPT       ?= -O1
VFLAGS     := --binary --timing --assert -Wall -Wno-fatal --x-assign unique --x-initial unique \
              -CFLAGS $(COPT) -Irtl -j $(JOBS)

UNITS      := $(notdir $(wildcard dv/unit/*))

# Verible's parser stops on the package's field named units and on the RAM
# wrappers' macro selection, so those three files keep a hand layout
VERIBLE_SRC := $(filter-out rtl/mw_pkg.sv rtl/mw_ram_1p.sv rtl/mw_ram_1r1w.sv,$(wildcard rtl/*.sv))

.PHONY: all ci ci-elab ci-unit-mutants lint test test-unit test-top elab mutants model unit synth pnr clean

all: lint test elab

# What CI runs. After lint every stage runs side by side, because the longest
# top-level tests leave most cores idle. The top-level tests set the time, so
# the other stages run at a lower priority. The mutants wait for the unit tests
# and run even when one of them fails, since they check their own units.
ci: lint
	$(MAKE) --no-print-directory -k -j3 test-top ci-elab ci-unit-mutants

ci-elab:
	nice -n 10 $(MAKE) --no-print-directory elab

ci-unit-mutants:
	status=0; nice -n 10 scripts/run_tests.sh $(BUILD) unit || status=1; \
	nice -n 10 $(MAKE) --no-print-directory mutants || status=1; exit $$status

# Verilator -Wall and slang on the shipped build
lint:
	$(VERILATOR) --lint-only -Wall -Irtl rtl/lint/verilator.vlt -f $(RTL_F) --top-module mw_top
	$(SLANG) -q -f $(RTL_F) --top mw_top -Werror
	for f in $(VERIBLE_SRC); do verible-verilog-format --flagfile=rtl/lint/verible.flags --verify $$f \
	  || { echo "lint: $$f is not formatted with Verible"; exit 1; }; done

# Yosys elaboration: no latch, loop, undriven or multiply driven net
elab:
	mkdir -p $(BUILD)/elab
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl

# Unit and top-level tests
test:
	scripts/run_tests.sh $(BUILD)

test-unit:
	scripts/run_tests.sh $(BUILD) unit

test-top:
	scripts/run_tests.sh $(BUILD) top

# One unit testbench: make unit U=mapc
unit:
	@test -n "$(U)" || (echo "set U=<unit>"; exit 1)
	mkdir -p $(BUILD)/unit/$(U)
	$(VERILATOR) $(VFLAGS) -Mdir $(BUILD)/unit/$(U) -f dv/unit/$(U)/files.f --top-module tb_$(U) -o sim > $(BUILD)/unit/$(U)/build.log 2>&1 || (tail -40 $(BUILD)/unit/$(U)/build.log; exit 1)
	$(BUILD)/unit/$(U)/sim +verilator+seed+1 +verilator+rand+reset+2 $(PLUSARGS)

# Planted one-line faults of the units whose own tests pass
mutants:
	scripts/mutants.py run --jobs $(JOBS) --build $(BUILD)/mutants --unit-results $(BUILD)/logs/unit_results.txt

model:
	$(MAKE) -C model

# Synthesis timed at the slow corner: make synth, or make synth UNIT=mw_blk
synth:
	syn/synth.sh synth $(UNIT)

# Place and route of one unit, timed at both corners: make pnr UNIT=mw_upd
pnr:
	@test -n "$(UNIT)" || (echo "set UNIT=<module>"; exit 1)
	syn/synth.sh pnr $(UNIT)

clean:
	rm -rf $(BUILD)

# Measured targets of the top-level tests: make measure
include dv/tests/measure.mk
