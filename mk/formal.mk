# FORMAL
# SymbiYosys proofs of the rename, issue-queue, MSHR, VIQ and load-ordering
# invariants, and the same properties as concurrent assertions in Verilator
# with random stimulus.

BUILD_DIR ?= build
FORMAL_BUILD := $(BUILD_DIR)/formal
SBY ?= sby
VERILATOR ?= verilator
FORMAL_JOBS ?= 2
FORMAL_TIMEOUT ?= 1800
FORMAL_CYCLES ?= 50000
FORMAL_SEEDS ?= 1 2 3
FORMAL_KNOWN := formal/known_failures.txt

# unit.task, one SymbiYosys task of formal/ooe_<unit>.sby each
FORMAL_PROOFS := \
	issue_queue.depth4_pdr \
	issue_queue.depth6_pdr \
	issue_queue.depth4_progress_pdr \
	dcache_mshr.mshr4_pdr \
	rename.bmc4 \
	rename.ckpt2_kind \
	rename.ckpt2_cover7 \
	rename.ckpt3_bmc8 \
	rename.ckpt3_cover7 \
	rename.reg1_kind \
	rename.reg1_cover7 \
	viq.rows4_tags4_pdr \
	lq_order.lq4_sq4_kind \
	lq_order.lq3_sq4_kind

# Proofs over about three CPU-minutes, run by formal-long outside CI
FORMAL_LONG_PROOFS := rename.reg1_rob8_kind

# simulation runs of the wrappers
FORMAL_SIMS := issue_queue_depth6 issue_queue_depth4_noreissue dcache_mshr rename rename_ckpt2 \
	rename_reg1 viq lq_order

FORMAL_SIM_TOP_issue_queue_depth6 := ooe_issue_queue_formal \#(.DEPTH(6), .REISSUE(1))
FORMAL_SIM_TOP_issue_queue_depth4_noreissue := ooe_issue_queue_formal \#(.DEPTH(4), .REISSUE(0))
FORMAL_SIM_TOP_dcache_mshr := ooe_dcache_mshr_formal
FORMAL_SIM_TOP_rename := ooe_rename_formal
FORMAL_SIM_TOP_rename_ckpt2 := ooe_rename_formal \#(.ROB_W(2))
FORMAL_SIM_TOP_rename_reg1 := ooe_rename_formal \#(.ROB_W(2))
FORMAL_SIM_TOP_viq := ooe_viq_formal
FORMAL_SIM_TOP_lq_order := ooe_lq_order_formal \#(.DEPTH(6), .IDX_W(3))

FORMAL_ISSUE_FILES := formal/ooe_issue_queue_formal.sv rtl/issue/ooe_issue_queue.v \
	rtl/issue/ooe_issue_release.v
FORMAL_SIM_FILES_issue_queue_depth6 := $(FORMAL_ISSUE_FILES)
FORMAL_SIM_FILES_issue_queue_depth4_noreissue := $(FORMAL_ISSUE_FILES)
FORMAL_SIM_FILES_dcache_mshr := formal/ooe_dcache_mshr_formal.sv rtl/dcache/ooe_dcache_mshr.v
# The size headers go first so that their macros outlive the guarded defaults.
FORMAL_SIM_FILES_rename := formal/ooe_rename_sizes.vh formal/ooe_rename_formal.sv \
	rtl/common/ooe_clock_gate.v rtl/front/ooe_free_list.v rtl/front/ooe_rename_checkpoint.v rtl/front/ooe_rename.v
FORMAL_SIM_FILES_rename_ckpt2 := $(FORMAL_SIM_FILES_rename)
FORMAL_SIM_DEFINES_rename_ckpt2 := -DOOE_RENAME_TWO_CKPT
FORMAL_SIM_FILES_rename_reg1 := $(FORMAL_SIM_FILES_rename)
FORMAL_SIM_DEFINES_rename_reg1 := -DOOE_RENAME_ONE_REG
FORMAL_SIM_FILES_lq_order := formal/ooe_lq_order_sizes.vh formal/ooe_lq_order_formal.sv \
	rtl/lsu/ooe_lq_order_check.v
# The VIQ run also carries the bound checkers of both units.
FORMAL_SIM_FILES_viq := formal/ooe_viq_formal.sv $(shell cat rtl/viq/viq.f rtl/viq/checkers.f)

FORMAL_VFLAGS := --binary --timing --assert -j 1 -O2 -CFLAGS -O2 -Irtl/include -Wno-fatal \
	-Wno-WIDTH -Wno-UNUSED -Wno-DECLFILENAME -Wno-PINMISSING

FORMAL_RESULTS := $(addprefix $(FORMAL_BUILD)/,$(addsuffix .proof,$(FORMAL_PROOFS))) \
	$(addprefix $(FORMAL_BUILD)/,$(addsuffix .sim,$(FORMAL_SIMS)))
FORMAL_LONG_RESULTS := $(addprefix $(FORMAL_BUILD)/,$(addsuffix .proof,$(FORMAL_LONG_PROOFS)))

.PHONY: formal formal-run formal-force formal-long

formal:
	@mkdir -p $(FORMAL_BUILD)
	@rm -f $(FORMAL_RESULTS)
	@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory -j $(FORMAL_JOBS) -k formal-run; \
	passed=0; failed=0; unexpected=0; \
	for result in $(FORMAL_RESULTS); do \
	  name=$$(basename $$result); name=$${name%.*}; \
	  if [ -f $$result ]; then line=$$(cat $$result); else line="ERROR $$name 0 no result"; fi; \
	  status=$${line%% *}; name=$$(echo "$$line" | awk '{ print $$2 }'); \
	  known=$$(awk -v n="$$name" '$$1 == n { print "yes" }' $(FORMAL_KNOWN)); \
	  if [ "$$status" = PASS ]; then \
	    passed=$$((passed + 1)); \
	    if [ -n "$$known" ]; then \
	      unexpected=$$((unexpected + 1)); echo "$$line (listed as a known failure)"; \
	    else \
	      echo "$$line"; \
	    fi; \
	  else \
	    failed=$$((failed + 1)); \
	    if [ -n "$$known" ]; then \
	      echo "$$line (known failure)"; \
	    else \
	      unexpected=$$((unexpected + 1)); echo "$$line"; \
	    fi; \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$unexpected -eq 0

formal-run: $(FORMAL_RESULTS)

formal-long:
	@mkdir -p $(FORMAL_BUILD)
	@rm -f $(FORMAL_LONG_RESULTS)
	@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory -j $(FORMAL_JOBS) -k \
	  $(FORMAL_LONG_RESULTS); \
	failed=0; \
	for result in $(FORMAL_LONG_RESULTS); do \
	  if [ -f $$result ]; then line=$$(cat $$result); else line="ERROR $$result 0 no result"; fi; \
	  echo "$$line"; \
	  if [ "$${line%% *}" != PASS ]; then failed=$$((failed + 1)); fi; \
	done; \
	test $$failed -eq 0

formal-force:

# Every run writes one line: status, name, seconds and the failure detail.
$(FORMAL_BUILD)/%.proof: formal-force
	@mkdir -p $(FORMAL_BUILD)
	@unit=$(basename $*); task=$(subst .,,$(suffix $*)); dir=$(FORMAL_BUILD)/$$unit-$$task; \
	start=$$(date +%s); \
	timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $$dir formal/ooe_$$unit.sby $$task \
	  > $(FORMAL_BUILD)/$$unit-$$task.log 2>&1; \
	code=$$?; seconds=$$(( $$(date +%s) - start )); \
	status=$$(awk '{ print $$1; exit }' $$dir/status 2>/dev/null); \
	if [ $$code -eq 124 ]; then status=TIMEOUT; fi; \
	if [ -z "$$status" ]; then status=ERROR; fi; \
	detail=$$(grep -m1 -o 'failed assertion.*' $(FORMAL_BUILD)/$$unit-$$task.log); \
	echo "$$status $* $$seconds $$detail" > $@; \
	echo "$$status $* $${seconds}s"

$(FORMAL_BUILD)/%.sim: formal-force
	@mkdir -p $(FORMAL_BUILD)/sim-$*
	@start=$$(date +%s); log=$(FORMAL_BUILD)/sim-$*/run.log; status=PASS; \
	$(VERILATOR) $(FORMAL_VFLAGS) --Mdir $(FORMAL_BUILD)/sim-$* --top-module ooe_formal_tb \
	  '-DFORMAL_TOP=$(FORMAL_SIM_TOP_$*)' -DFORMAL_CYCLES=$(FORMAL_CYCLES) $(FORMAL_SIM_DEFINES_$*) \
	  formal/ooe_formal_tb.sv $(FORMAL_SIM_FILES_$*) > $(FORMAL_BUILD)/sim-$*/build.log 2>&1 \
	  || status=ERROR; \
	: > $$log; \
	for seed in $(FORMAL_SEEDS); do \
	  if [ $$status = PASS ]; then \
	    (cd $(FORMAL_BUILD)/sim-$* && ./Vooe_formal_tb +verilator+seed+$$seed) \
	      > $$log.$$seed 2>&1 && grep -q '^PASS' $$log.$$seed || status=FAIL; \
	    cat $$log.$$seed >> $$log; rm -f $$log.$$seed; \
	  fi; \
	done; \
	seconds=$$(( $$(date +%s) - start )); \
	detail=$$(grep -m1 -o 'Assertion failed in [^:]*' $$log); \
	echo "$$status sim_$* $$seconds $$detail" > $@; \
	echo "$$status sim_$* $${seconds}s"

# ISSUE-QUEUE PARTS
# The queue's matrices and payload store are modules of their own.
FORMAL_ISSUE_PARTS := rtl/common/ooe_ram_multiport.v rtl/issue/ooe_issue_matrix.v
FORMAL_SIM_FILES_issue_queue_depth6 += $(FORMAL_ISSUE_PARTS)
FORMAL_SIM_FILES_issue_queue_depth4_noreissue += $(FORMAL_ISSUE_PARTS)
