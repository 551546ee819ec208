# VERIFICATION
# Programs, the standalone ISA model, the engine testbench and the test runs.
# The top Makefile provides RTL_FILES and includes this file.

BUILD_DIR ?= build
DV_BUILD := $(BUILD_DIR)/dv
DV_JOBS ?= $(JOBS)
DV_BUILD_JOBS ?= 2
DV_PARAM_BUILD_JOBS ?= 1
DV_RANDOM_SEEDS := 1 2 3 4 5 6 7 8
DV_LONG_SEEDS := 101 102 103 104
DV_LONG_BLOCKS := 20000

RISCV_PREFIX ?= riscv64-unknown-elf-
DV_CC := $(RISCV_PREFIX)gcc
DV_OBJCOPY := $(RISCV_PREFIX)objcopy
DV_ARCH_FLAGS := -march=rv64ima_zicsr_zifencei_zba_zbb -mabi=lp64 -nostdlib -ffreestanding
DV_LINK_FLAGS := -T dv/tests/cases/common/ooe_link.ld -Wl,--no-warn-rwx-segments
DV_COMMON := dv/tests/cases/common/ooe_crt0.S dv/tests/cases/common/ooe_test.h dv/tests/cases/common/ooe_link.ld

DV_CASES := $(patsubst dv/tests/cases/%.S,%,$(wildcard dv/tests/cases/*.S))
DV_IRQ_SEEDS := 3
DV_LONG_IRQ_SEEDS := 102
DV_RANDOM := $(foreach seed,$(DV_RANDOM_SEEDS),rand_$(seed)) $(foreach seed,$(DV_LONG_SEEDS),rand_long_$(seed)) \
	$(foreach seed,$(DV_IRQ_SEEDS),rand_irq_$(seed)) $(foreach seed,$(DV_LONG_IRQ_SEEDS),rand_long_irq_$(seed))
DV_PROGRAMS := $(DV_CASES) $(DV_RANDOM)
DV_HEX := $(foreach prog,$(DV_PROGRAMS),$(DV_BUILD)/progs/$(prog).hex)

VERILATOR ?= verilator
DV_VFLAGS := --binary --timing -O2 -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 --output-split 20000 \
	--output-split-cfuncs 2000 --x-initial unique --x-assign unique --assert -Wno-fatal -Wno-WIDTH \
	-Wno-UNUSED -Wno-DECLFILENAME -Wno-VARHIDDEN

# bound RTL checkers of every unit that has them
DV_RTL_CHECKERS := $(foreach list,$(wildcard rtl/*/checkers.f),-f $(list))

DV_TB_FILES := dv/tb/ooe_tb_pkg.sv dv/tb/ooe_tb_isa_model.sv dv/tb/ooe_tb_frontend.sv \
	dv/tb/ooe_tb_axi_l2.sv dv/tb/ooe_tb_irq.sv dv/tb/ooe_tb_checkers.sv dv/unit/viq/ooe_viq_monitors.sv \
	dv/tb/ooe_tb_top.sv
DV_TB_FILES += dv/tb/ooe_tb_dispatch_monitor.sv
DV_TB_FILES += dv/tb/ooe_tb_branch_monitor.sv
DV_TB_FILES += dv/tb/ooe_tb_perf_account.sv
DV_MODEL_FILES := dv/tb/ooe_tb_pkg.sv dv/tb/ooe_tb_isa_model.sv dv/tb/ooe_tb_model_top.sv

# Parameter end points, one build each: name and -G flags
DV_PARAM_SETS := rob64 rob192 intiq16 intiq32 memiq16 memiq32 tags8 tags32 mshrs4 mshrs16
DV_G_rob64 := -GROB_DEPTH=64
DV_G_rob192 := -GROB_DEPTH=192
DV_G_intiq16 := -GINT_IQ_DEPTH=16
DV_G_intiq32 := -GINT_IQ_DEPTH=32
DV_G_memiq16 := -GMEM_IQ_DEPTH=16
DV_G_memiq32 := -GMEM_IQ_DEPTH=32
DV_G_tags8 := -GNUM_TAGS=8
DV_G_tags32 := -GNUM_TAGS=32
DV_G_mshrs4 := -GNUM_MSHRS=4
DV_G_mshrs16 := -GNUM_MSHRS=16

# Every parameter at its low end in one build and at its high end in the other
DV_PARAM_ENDS := low high
DV_G_low := $(DV_G_rob64) $(DV_G_intiq16) $(DV_G_memiq16) $(DV_G_tags8) $(DV_G_mshrs4)
DV_G_high := $(DV_G_rob192) $(DV_G_intiq32) $(DV_G_memiq32) $(DV_G_tags32) $(DV_G_mshrs16)

DV_RUN := python3 dv/scripts/ooe_run_tests.py --build $(DV_BUILD) --list dv/tests/ooe_tests.txt \
	--known dv/known_issues.txt -j $(DV_JOBS)

DV_PARAM_SIMS := $(foreach set,$(DV_PARAM_SETS),$(DV_BUILD)/tb_$(set)/ooe_tb)
DV_END_SIMS := $(foreach set,$(DV_PARAM_ENDS),$(DV_BUILD)/tb_$(set)/ooe_tb)

# Testbench cover modules, when the coverage plan has them
DV_COVER_F := $(wildcard dv/coverage/cover.f)
DV_COVER := $(addprefix -f ,$(DV_COVER_F))
DV_COVER_FILES := $(DV_COVER_F) $(filter %.sv %.v %.svh %.vh,$(if $(DV_COVER_F),$(shell cat $(DV_COVER_F))))

.PHONY: dv-programs dv-model dv-tb dv-params dv-ends dv-model-selftest test-top test-top-params \
	test-top-params-full test-long dv-tb-try dv-ends-try dv-params-try dv-bound-try test-top-bound-small \
	test-top-corners

# PROGRAMS
dv-programs: $(DV_HEX)

$(DV_BUILD)/progs/%.elf: dv/tests/cases/%.S $(DV_COMMON)
	@mkdir -p $(dir $@)
	$(DV_CC) $(DV_ARCH_FLAGS) -Idv/tests/cases/common $(DV_LINK_FLAGS) dv/tests/cases/common/ooe_crt0.S $< -o $@

$(DV_BUILD)/progs/rand_long_irq_%.S: dv/scripts/ooe_gen_random.py mk/dv.mk
	@mkdir -p $(dir $@)
	python3 $< --seed $* --blocks $(DV_LONG_BLOCKS) --interrupts -o $@

$(DV_BUILD)/progs/rand_long_%.S: dv/scripts/ooe_gen_random.py mk/dv.mk
	@mkdir -p $(dir $@)
	python3 $< --seed $* --blocks $(DV_LONG_BLOCKS) -o $@

$(DV_BUILD)/progs/rand_irq_%.S: dv/scripts/ooe_gen_random.py
	@mkdir -p $(dir $@)
	python3 $< --seed $* --interrupts -o $@

$(DV_BUILD)/progs/rand_%.S: dv/scripts/ooe_gen_random.py
	@mkdir -p $(dir $@)
	python3 $< --seed $* -o $@

$(DV_BUILD)/progs/rand_%.elf: $(DV_BUILD)/progs/rand_%.S $(DV_COMMON)
	$(DV_CC) $(DV_ARCH_FLAGS) -Idv/tests/cases/common $(DV_LINK_FLAGS) dv/tests/cases/common/ooe_crt0.S $< -o $@

$(DV_BUILD)/progs/%.hex: $(DV_BUILD)/progs/%.elf
	$(DV_OBJCOPY) -O verilog --change-addresses -0x80000000 $< $@

.PRECIOUS: $(DV_BUILD)/progs/%.elf $(DV_BUILD)/progs/rand_%.elf $(DV_BUILD)/progs/rand_%.S $(DV_BUILD)/progs/rand_long_%.S \
	$(DV_BUILD)/progs/rand_irq_%.S $(DV_BUILD)/progs/rand_long_irq_%.S

# SIMULATORS
dv-model: $(DV_BUILD)/model/ooe_model

$(DV_BUILD)/model/ooe_model: $(DV_MODEL_FILES)
	@mkdir -p $(dir $@)
	$(VERILATOR) $(DV_VFLAGS) -j $(DV_BUILD_JOBS) --top-module ooe_tb_model_top -Mdir $(DV_BUILD)/model/obj \
		-o ../ooe_model $(DV_MODEL_FILES)

dv-tb: $(DV_BUILD)/tb_default/ooe_tb

dv-params: $(DV_PARAM_SIMS)

dv-ends: $(DV_END_SIMS)

$(DV_BUILD)/tb_default/ooe_tb: $(DV_TB_FILES) $(RTL_FILES) $(DV_COVER_FILES)
	@mkdir -p $(dir $@)
	@rm -f $@
	$(VERILATOR) $(DV_VFLAGS) -j $(DV_BUILD_JOBS) +incdir+rtl/include -f rtl/ooe_core.f $(DV_RTL_CHECKERS) \
		--top-module ooe_tb_top -Mdir $(DV_BUILD)/tb_default/obj -o ../ooe_tb $(DV_TB_FILES) $(DV_COVER)

$(DV_BUILD)/tb_low/ooe_tb $(DV_BUILD)/tb_high/ooe_tb: DV_PARAM_BUILD_JOBS := $(DV_BUILD_JOBS)

$(DV_BUILD)/tb_%/ooe_tb: $(DV_TB_FILES) $(RTL_FILES) $(DV_COVER_FILES)
	@mkdir -p $(dir $@)
	@rm -f $@
	$(VERILATOR) $(DV_VFLAGS) -j $(DV_PARAM_BUILD_JOBS) +incdir+rtl/include -f rtl/ooe_core.f $(DV_RTL_CHECKERS) \
		--top-module ooe_tb_top $(DV_G_$*) -Mdir $(DV_BUILD)/tb_$*/obj -o ../ooe_tb $(DV_TB_FILES) $(DV_COVER)

# RUNS
# The engine builds run in a sub-make whose failure is ignored, so that the
# runner still runs every other build and fails each test of a missing one.
# Targets that share a build name the same -try target, so that make builds it
# once and no job waits on another's build.
DV_SUBMAKE := --no-print-directory -k -f $(firstword $(MAKEFILE_LIST))

dv-tb-try:
	-@$(MAKE) $(DV_SUBMAKE) dv-tb

dv-ends-try:
	-@$(MAKE) $(DV_SUBMAKE) dv-ends

dv-params-try:
	-@$(MAKE) $(DV_SUBMAKE) dv-params

dv-model-selftest: dv-programs dv-model
	$(DV_RUN) --mode model --group model

test-top: dv-tb-try dv-programs
	$(DV_RUN) --mode top --group top

# The programs of group params with every parameter at its low end and at its
# high end, in make test
test-top-params: dv-ends-try dv-programs
	$(DV_RUN) --mode top --group params --params "$(DV_PARAM_ENDS)"

# The same programs and those of group params-full at each end point alone
test-top-params-full: dv-params-try dv-programs
	$(DV_RUN) --mode top --group params,params-full --params "$(DV_PARAM_SETS)"

test-long: dv-tb-try dv-programs
	$(DV_RUN) --mode top --group long

# Directed programs run again with their corner case required, outside make test
test-top-corners: dv-tb-try dv-programs
	$(DV_RUN) --mode top --group corners

# DISPATCH BOUND ON SMALL QUEUES
# The programs of group bound-small on a build with INT_IQ_DEPTH 16 and
# NUM_TAGS 8 and every other parameter at its default, outside make test
DV_G_iq16tags8 := $(DV_G_intiq16) $(DV_G_tags8)

dv-bound-try:
	-@$(MAKE) $(DV_SUBMAKE) $(DV_BUILD)/tb_iq16tags8/ooe_tb

test-top-bound-small: dv-bound-try dv-programs
	$(DV_RUN) --mode top --group bound-small --params iq16tags8

# DATA-SPECULATION PROGRAMS
# Seeds in DV_SPEC_CONTROL_SEEDS also write mspecctl, which Spike does not know.
DV_SPEC_SEEDS := 1 2 3 4 5 6 7 8
DV_SPEC_CONTROL_SEEDS := 1 2 3 4 201
DV_SPEC_LONG_SEEDS := 201 202
DV_SPEC_BLOCKS := 24
DV_SPEC_LONG_BLOCKS := 600
DV_SPEC_LONG_REGION := 128
DV_SPEC := $(foreach seed,$(DV_SPEC_SEEDS),rand_spec_$(seed)) \
	$(foreach seed,$(DV_SPEC_LONG_SEEDS),rand_spec_long_$(seed))
DV_PROGRAMS += $(DV_SPEC)
DV_HEX += $(foreach prog,$(DV_SPEC),$(DV_BUILD)/progs/$(prog).hex)
dv_spec_control = $(if $(filter $(1),$(DV_SPEC_CONTROL_SEEDS)),--spec-control)

dv-programs: $(foreach prog,$(DV_SPEC),$(DV_BUILD)/progs/$(prog).hex)

$(DV_BUILD)/progs/rand_spec_long_%.S: dv/scripts/ooe_gen_random.py mk/dv.mk
	@mkdir -p $(dir $@)
	python3 $< --speculation --seed $* --blocks $(DV_SPEC_LONG_BLOCKS) --region $(DV_SPEC_LONG_REGION) \
		$(call dv_spec_control,$*) -o $@

$(DV_BUILD)/progs/rand_spec_%.S: dv/scripts/ooe_gen_random.py mk/dv.mk
	@mkdir -p $(dir $@)
	python3 $< --speculation --seed $* --blocks $(DV_SPEC_BLOCKS) $(call dv_spec_control,$*) -o $@

.PRECIOUS: $(DV_BUILD)/progs/rand_spec_%.S $(DV_BUILD)/progs/rand_spec_long_%.S
