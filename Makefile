# Mealworm-FTL build

SHELL      := /bin/bash
VERILATOR  ?= verilator
SLANG      ?= slang
YOSYS      ?= yosys
BUILD      ?= build
JOBS       ?= $(shell nproc)

RTL_F      := rtl/mw.f
VFLAGS     := --cc --exe --main --timing --assert -Wall -Wno-fatal --x-assign unique --x-initial unique -Irtl

# Build unit testbenches without optimization, except where the test runs
# long enough to repay the longer compile
UNITS_O1   := cmd gc mapc par
COPT       ?= $(if $(filter $(U),$(UNITS_O1)),-O1,-O0)

# Take the Verilator runtime from ccache where it is installed. Every
# testbench build compiles the same runtime files, so they are always built
# at -O1 to hit in the cache.
OBJCACHE   ?= $(firstword $(wildcard $(addsuffix /ccache,$(subst :, ,$(PATH)))))
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache

# Compile on the job server of an outer make -j, or else on JOBS jobs
COMPILE_JOBS = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(JOBS))

UNITS      := $(patsubst dv/unit/%/files.f,%,$(wildcard dv/unit/*/files.f))

# Verible's parser stops on the package's field named units and on the RAM
# wrappers' macro selection, so those three files keep a hand layout
VERIBLE_SRC := $(filter-out rtl/mw_pkg.sv rtl/mw_ram_1p.sv rtl/mw_ram_1r1w.sv,$(wildcard rtl/*.sv))

.PHONY: all ci ci-jobs ci-lint ci-elab ci-top lint test test-unit test-top elab mutants regress model unit \
        synth pnr gate_reset gate_top clean FORCE

all: lint test elab

# Unit and mutant jobs, longest first by dv/tests/unit_times.txt and
# dv/mutants/times.txt, with the jobs that have no time yet ahead
UNIT_ORDER      := $(shell printf '%s\n' $(UNITS) | awk 'NR == FNR { secs[$$1] = $$2; next } \
                     { job = "unit_" $$1; print (job in secs ? secs[job] : 1e9), $$1 }' \
                     dv/tests/unit_times.txt - | sort -gr | cut -d' ' -f2)
UNIT_RESULTS    := $(UNIT_ORDER:%=$(BUILD)/logs/unit_%.result)
MUTANT_ROWS     := $(filter $(addprefix %:,$(UNITS)),$(if $(wildcard scripts/mutants.py),$(shell scripts/mutants.py list)))
MUTANT_VERDICTS := $(foreach row,$(MUTANT_ROWS),$(BUILD)/mutants/$(firstword $(subst :, ,$(row))).verdict)

# What CI runs. Every job and every C++ compile inside a job takes its slot
# from one make -j of JOBS, so the top-level tests, unit tests and mutants
# share the cores without oversubscribing them. A unit's mutants start once
# its own test has ended. Each job adds a line to build/ci_jobs.txt, and the
# time of each stage is summed up from it into build/ci_times.txt.
CI_JOBS  := $(abspath $(BUILD))/ci_jobs.txt
CI_TIMES := $(abspath $(BUILD))/ci_times.txt

ci:
	@mkdir -p $(BUILD)/logs
	@rm -f $(CI_JOBS) $(CI_TIMES) $(BUILD)/logs/unit_*.result $(BUILD)/mutants/*.verdict
	@echo "== ci: $(words $(UNIT_RESULTS)) unit testbenches, $(words $(MUTANT_VERDICTS)) mutants" \
	  "and the top-level tests on $(JOBS) jobs"
	@start=$$(date +%s); status=0; export CI_JOBS=$(CI_JOBS); \
	$(MAKE) --no-print-directory -k -j$(JOBS) ci-jobs || status=1; \
	echo "== ci: top-level tests"; grep -E '^(top: ([0-9]+ passed|BUILD)|FAILED|KNOWN FAIL |\*\*\*)' $(BUILD)/logs/top.log; \
	echo "== ci: unit tests"; scripts/run_tests.sh $(BUILD) --summary || status=1; \
	echo "== ci: mutants"; scripts/mutants.py report --build $(BUILD)/mutants || status=1; \
	echo "== ci: wall and CPU time of each stage"; \
	{ scripts/timed.sh --report $(CI_JOBS); echo "make ci $$(( $$(date +%s) - start )) s on $(JOBS) jobs"; } \
	  | tee $(CI_TIMES); \
	if [ $$status = 0 ]; then echo "== ci: passed"; else echo "== ci: FAILED"; fi; exit $$status

ci-jobs: ci-top $(UNIT_RESULTS) ci-lint ci-elab $(MUTANT_VERDICTS)

ci-top:
	+@set -o pipefail; KNOWN=skip scripts/run_top_tests.sh $(BUILD) dv/tests/top_tests.txt $(TOP_TESTS) \
	  | tee $(BUILD)/logs/top.log

ci-lint ci-elab:
	@scripts/timed.sh $(@:ci-%=%) $(@:ci-%=%) $(MAKE) --no-print-directory $(@:ci-%=%) > $(BUILD)/logs/$@.log 2>&1 \
	  && echo "PASS $(@:ci-%=%)" || { tail -20 $(BUILD)/logs/$@.log; echo "FAIL $(@:ci-%=%)"; exit 1; }

$(BUILD)/logs/unit_%.result: FORCE
	+@scripts/timed.sh "unit tests" unit_$* scripts/run_tests.sh $(BUILD) $*

$(foreach row,$(MUTANT_ROWS),$(eval $(BUILD)/mutants/$(firstword $(subst :, ,$(row))).verdict: \
  $(BUILD)/logs/unit_$(lastword $(subst :, ,$(row))).result))

$(BUILD)/mutants/%.verdict:
	+@scripts/timed.sh mutants $* scripts/mutants.py run --ids $* --build $(BUILD)/mutants --unit-logs $(BUILD)/logs

FORCE:

# Verilator -Wall and slang on the shipped build
lint:
	$(VERILATOR) --lint-only -Wall -Irtl rtl/lint/verilator.vlt -f $(RTL_F) --top-module mw_top
	$(SLANG) -q -f $(RTL_F) --top mw_top -Werror
	for f in $(VERIBLE_SRC); do verible-verilog-format --flagfile=rtl/lint/verible.flags --verify $$f \
	  || { echo "lint: $$f is not formatted with Verible"; exit 1; }; done

# Yosys elaboration: no latch, loop, undriven or multiply driven net
elab:
	mkdir -p $(BUILD)/elab
	ELAB_BUILD=$(BUILD)/elab TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl

# Unit and top-level tests of CI. The known-failing top-level tests run in make regress.
test:
	@mkdir -p $(BUILD)/logs
	@rm -f $(BUILD)/logs/unit_*.result
	@status=0; $(MAKE) --no-print-directory -k -j$(JOBS) ci-top $(UNIT_RESULTS) || status=1; \
	scripts/run_tests.sh $(BUILD) --summary || status=1; exit $$status

test-unit:
	@mkdir -p $(BUILD)/logs
	@rm -f $(BUILD)/logs/unit_*.result
	@status=0; $(MAKE) --no-print-directory -k -j$(JOBS) $(UNIT_RESULTS) || status=1; \
	scripts/run_tests.sh $(BUILD) --summary || status=1; exit $$status

test-top:
	KNOWN=skip scripts/run_top_tests.sh $(BUILD) dv/tests/top_tests.txt $(TOP_TESTS)

# Every top-level test that CI leaves out, with a summary in build/regress/summary.txt
regress:
	scripts/regress.sh $(BUILD)/regress

# One unit testbench: make unit U=mapc
unit:
	@test -n "$(U)" || (echo "set U=<unit>"; exit 1)
	mkdir -p $(BUILD)/unit/$(U)
	$(VERILATOR) $(VFLAGS) -Mdir $(BUILD)/unit/$(U) -f dv/unit/$(U)/files.f --top-module tb_$(U) -o sim \
	  > $(BUILD)/unit/$(U)/build.log 2>&1 || (tail -40 $(BUILD)/unit/$(U)/build.log; exit 1)
	$(MAKE) --no-print-directory -C $(BUILD)/unit/$(U) -f Vtb_$(U).mk $(COMPILE_JOBS) OBJCACHE=$(OBJCACHE) \
	  OPT_FAST=$(COPT) OPT_SLOW=$(COPT) OPT_GLOBAL=-O1 >> $(BUILD)/unit/$(U)/build.log 2>&1 \
	  || (tail -40 $(BUILD)/unit/$(U)/build.log; exit 1)
	$(BUILD)/unit/$(U)/sim +verilator+seed+1 +verilator+rand+reset+2 $(PLUSARGS)

# Planted one-line faults of the units whose own tests pass, after those tests
mutants:
	@mkdir -p $(BUILD)/logs
	@rm -f $(BUILD)/logs/unit_*.result $(BUILD)/mutants/*.verdict
	@status=0; $(MAKE) --no-print-directory -k -j$(JOBS) $(MUTANT_VERDICTS) || status=1; \
	scripts/mutants.py report --build $(BUILD)/mutants || status=1; exit $$status

model:
	$(MAKE) -C model

# Synthesis timed at the slow corner: make synth, or make synth UNIT=mw_blk.
# Fails on negative setup slack or a missing figure.
synth:
	syn/synth.sh synth $(UNIT)

# Place and route timed at both corners: every layout of syn/layouts.txt, or one unit with
# make pnr UNIT=mw_upd [PARAMS="name=value ..."]. Fails on negative setup or hold slack at either
# corner, router DRC violations, an unrouted net or a missing figure.
pnr:
	$(if $(UNIT),syn/synth.sh pnr $(UNIT) $(PARAMS),syn/synth.sh layouts)

# Reset from X in Icarus on the netlist of make synth UNIT=<module>, or on NETLIST=<file>
gate_reset:
	@test -n "$(UNIT)" || (echo "set UNIT=<module>"; exit 1)
	NETLIST=$(NETLIST) syn/synth.sh gate_reset $(UNIT)

# Smoke test of the top testbench on the netlist of mw_top, or with the netlists of the
# named modules in the RTL top: make gate_top UNIT="mw_csr mw_upd"
gate_top:
	NETLIST=$(NETLIST) syn/synth.sh gate_top "$(UNIT)"

clean:
	rm -rf $(BUILD)

# Measured targets of the top-level tests: make measure
include dv/tests/measure.mk
