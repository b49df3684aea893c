# Measured targets at the top level: make measure

MEASURE_TESTS := read_latency_r7 read_starve_r6 trim_r3_records update_rate throughput_r11 \
                 pf_r9_full_ring pf_r9_full_ring_wide pf_r3_trim \
                 mount_r12_time recovery_cut_long

.PHONY: measure

measure:
	mkdir -p $(BUILD)
	cat dv/tests/top_tests.txt dv/tests/regress.txt > $(BUILD)/measure_tests.txt
	set -o pipefail; scripts/run_top_tests.sh $(BUILD) $(BUILD)/measure_tests.txt $(MEASURE_TESTS) | grep -E '^(MEASURE|PASS|FAIL|KNOWN|top:)'
