# Mealworm-FTL protocol models

SHELL          := /bin/bash
BUILD          ?= ../build/model
RUMUR          ?= rumur
CC             ?= gcc
THREADS        ?= 4
TIMEOUT        ?= 300
PROTOCOL_BOUND ?= 30
PIPELINE_BOUND ?= 8

PROTOCOL_VARIANTS := 1 2 3 4 5 6 7 8 9 10 11
PIPELINE_VARIANTS := 1 2 3 4

RUNS := protocol_0 $(addprefix protocol_,$(PROTOCOL_VARIANTS)) \
        pipeline_0 $(addprefix pipeline_,$(PIPELINE_VARIANTS))

.PHONY: all protocol pipeline clean

all: $(RUNS:%=$(BUILD)/%.result)
	@echo "model results:"
	@cat $^

protocol: $(BUILD)/protocol_0.result $(PROTOCOL_VARIANTS:%=$(BUILD)/protocol_%.result)
pipeline: $(BUILD)/pipeline_0.result $(PIPELINE_VARIANTS:%=$(BUILD)/pipeline_%.result)

# Variant 0 must finish without an error. Every other variant must stop on
# an error trace. A timeout fails either way, and a failed run leaves no
# result file, so the next make runs it again.
define MODEL_RUN
$(BUILD)/$(1)_$(2).result: mw_$(1).m Makefile
	@mkdir -p $(BUILD)
	@echo "model $(1) variant $(2): generating"
	@sed -e 's/^  VARIANT: 0;/  VARIANT: $(2);/' -e 's/^  CHECK_PROGRESS: 1;/  CHECK_PROGRESS: 0;/' \
	  mw_$(1).m > $(BUILD)/$(1)_$(2).m
	@$(RUMUR) --quiet --threads $(THREADS) --bound $(3) --colour off \
	  $(BUILD)/$(1)_$(2).m --output $(BUILD)/$(1)_$(2).c
	@$(CC) -O2 -mcx16 -o $(BUILD)/$(1)_$(2) $(BUILD)/$(1)_$(2).c -lpthread
	@echo "model $(1) variant $(2): checking to depth $(3)"
	@start=$$$$(date +%s); \
	timeout $(TIMEOUT) $(BUILD)/$(1)_$(2) > $(BUILD)/$(1)_$(2).log 2>&1; rc=$$$$?; \
	secs=$$$$(( $$$$(date +%s) - start )); \
	states=$$$$(grep -Eo '[0-9]+ states, [0-9]+ rules fired' $(BUILD)/$(1)_$(2).log | cut -d' ' -f1); \
	error=$$$$(grep -A2 'error trace for the error' $(BUILD)/$(1)_$(2).log | tail -1 | sed 's/^[[:space:]]*//'); \
	if [ "$(2)" = 0 ]; then \
	  if [ $$$$rc -eq 0 ]; then verdict=PASS; else verdict=FAIL; fi; \
	else \
	  if [ $$$$rc -eq 1 ] && [ -n "$$$$error" ]; then verdict=PASS; else verdict=FAIL; fi; \
	fi; \
	printf '%-9s variant %-2s %-4s states %-9s %4ss rc %s %s\n' $(1) $(2) $$$$verdict "$$$$states" $$$$secs $$$$rc "$$$$error" \
	  | tee $$@.tmp; \
	if [ $$$$verdict = PASS ]; then mv $$@.tmp $$@; else exit 1; fi
endef

$(foreach v,0 $(PROTOCOL_VARIANTS),$(eval $(call MODEL_RUN,protocol,$(v),$(PROTOCOL_BOUND))))
$(foreach v,0 $(PIPELINE_VARIANTS),$(eval $(call MODEL_RUN,pipeline,$(v),$(PIPELINE_BOUND))))

clean:
	rm -rf $(BUILD)
