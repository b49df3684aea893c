# Mealworm-FTL build

SHELL      := /bin/bash
VERILATOR  ?= verilator
SLANG      ?= slang
YOSYS      ?= yosys
BUILD      ?= build
JOBS       ?= $(shell nproc)
HALF_JOBS  := $(shell echo $$(( $(JOBS) / 2 > 1 ? $(JOBS) / 2 : 1 )))

RTL_F      := rtl/mw.f
COPT       ?= -O1
VFLAGS     := --binary --timing --assert -Wall -Wno-fatal --x-assign unique --x-initial unique \
              -CFLAGS $(COPT) -Irtl -j $(JOBS)

UNITS      := $(notdir $(wildcard dv/unit/*))

# Verible's parser stops on the package's field named units and on the RAM
# wrappers' macro selection, so those three files keep a hand layout
VERIBLE_SRC := $(filter-out rtl/mw_pkg.sv rtl/mw_ram_1p.sv rtl/mw_ram_1r1w.sv,$(wildcard rtl/*.sv))

.PHONY: all ci ci-top ci-elab ci-unit-mutants lint test test-unit test-top elab mutants regress model unit synth \
        pnr clean

all: lint test elab

# What CI runs. After lint every stage runs side by side, because the longest
# top-level tests leave most cores idle. The top-level tests set the time, so
# the other stages run at a lower priority. The mutants wait for the unit tests
# and run even when one of them fails, since they check their own units. Each
# stage reports its wall time, and the times are listed again at the end.
CI_TIMES := $(abspath $(BUILD))/ci_times.txt

ci:
	@mkdir -p $(BUILD)
	@rm -f $(CI_TIMES)
	@start=$$(date +%s); status=0; export CI_TIMES=$(CI_TIMES); \
	echo "== ci: $(JOBS) jobs"; \
	if scripts/timed.sh lint $(MAKE) --no-print-directory lint; then \
	  $(MAKE) --no-print-directory -k -j3 ci-top ci-elab ci-unit-mutants || status=1; \
	else status=1; fi; \
	echo "total $$(( $$(date +%s) - start )) s" >> $(CI_TIMES); \
	echo "== ci: wall time of each stage"; cat $(CI_TIMES); \
	if [ $$status = 0 ]; then echo "== ci: passed"; else echo "== ci: FAILED"; fi; exit $$status

ci-top:
	KNOWN=skip scripts/run_tests.sh $(BUILD) top

ci-elab:
	nice -n 10 scripts/timed.sh elab $(MAKE) --no-print-directory elab

ci-unit-mutants:
	status=0; nice -n 10 scripts/timed.sh "unit tests" scripts/run_tests.sh $(BUILD) unit || status=1; \
	nice -n 10 scripts/timed.sh mutants $(MAKE) --no-print-directory mutants || status=1; exit $$status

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

# Unit and top-level tests of CI. The known-failing top-level tests run in make regress.
test:
	KNOWN=skip scripts/run_tests.sh $(BUILD)

test-unit:
	scripts/run_tests.sh $(BUILD) unit

test-top:
	KNOWN=skip scripts/run_tests.sh $(BUILD) top

# Every top-level test that CI leaves out, with a summary in build/regress/summary.txt
regress:
	scripts/regress.sh $(BUILD)/regress

# One unit testbench: make unit U=mapc
unit:
	@test -n "$(U)" || (echo "set U=<unit>"; exit 1)
	mkdir -p $(BUILD)/unit/$(U)
	$(VERILATOR) $(VFLAGS) -Mdir $(BUILD)/unit/$(U) -f dv/unit/$(U)/files.f --top-module tb_$(U) -o sim > $(BUILD)/unit/$(U)/build.log 2>&1 || (tail -40 $(BUILD)/unit/$(U)/build.log; exit 1)
	$(BUILD)/unit/$(U)/sim +verilator+seed+1 +verilator+rand+reset+2 $(PLUSARGS)

# Planted one-line faults of the units whose own tests pass
mutants:
	scripts/mutants.py run --jobs $(HALF_JOBS) --build $(BUILD)/mutants --unit-results $(BUILD)/logs/unit_results.txt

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
