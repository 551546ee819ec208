# MEASURED TARGETS
# The replay and speedup programs measure themselves with the performance
# counters and fail when a limit of the specification is missed. The report
# turns their records and the testbench's cycle accounting of each measured
# call into tables, and fails when either is missing or does not parse.

.PHONY: test-perf

TOP_TEST_TARGETS += test-perf

# More L2-model seeds, each a second run of every program (make test-perf
# PERF_SEEDS="101 202"). The report then gives each figure's mean and spread.
PERF_SEEDS ?=
PERF_REPORT := python3 dv/scripts/ooe_perf_report.py $(DV_BUILD)/runs/top \
	$(foreach seed,$(PERF_SEEDS),$(DV_BUILD)/runs/top-seed$(seed))

test-perf: dv-tb-try dv-programs
	@$(DV_RUN) --mode top --group perf; status=$$?; \
	for seed in $(PERF_SEEDS); do $(DV_RUN) --mode top --group perf --seed $$seed || status=1; done; \
	$(PERF_REPORT) || status=1; exit $$status

# REPLAY PROGRAMS AT THE PARAMETER ENDS
# Group perf-params on the all-low and the all-high build, outside make test,
# because its runs take several CPU-minutes. Each program still fails when the
# specification's replay limit is missed.
.PHONY: test-perf-params

test-perf-params: dv-ends-try dv-programs
	$(DV_RUN) --mode top --group perf-params --params "$(DV_PARAM_ENDS)"

# PROGRAM SOURCES that the pattern rule does not name
PERF_KERNELS := $(patsubst dv/tests/cases/perf_replay_%.S,%,$(wildcard dv/tests/cases/perf_replay_*.S)) \
	$(patsubst dv/tests/cases/perf_speedup_%.S,%,$(wildcard dv/tests/cases/perf_speedup_*.S))

$(foreach kernel,$(PERF_KERNELS),$(eval $(DV_BUILD)/progs/perf_replay_$(kernel).elf \
	$(DV_BUILD)/progs/perf_speedup_$(kernel).elf: dv/tests/cases/kernel_$(kernel).S))
$(patsubst dv/tests/cases/%.S,$(DV_BUILD)/progs/%.elf,$(wildcard dv/tests/cases/perf_*.S)) \
	$(DV_BUILD)/progs/csr_counters.elf: dv/tests/cases/common/ooe_perf.h
