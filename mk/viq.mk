# VERIFICATION ISSUE QUEUE AND TAG POOL
# Lint over the tag-count and depth end points, and a generic unit synthesis.

BUILD_DIR ?= build
VIQ_BUILD := $(BUILD_DIR)/viq
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

VIQ_RTL := $(shell cat rtl/viq/viq.f)
VIQ_CHECKERS := $(shell cat rtl/viq/checkers.f)
VIQ_TAG_COUNTS := 8 16 32
VIQ_DEPTHS := 16 20 24 32

# LINT
# Each unit alone, then with its bound checker, at every end point. Yosys
# also elaborates the default sizes to catch latches and loops.
.PHONY: lint-viq
lint-viq:
	@mkdir -p $(VIQ_BUILD)
	@set -e; \
	for tags in $(VIQ_TAG_COUNTS); do \
	  $(VERILATOR) --lint-only -Wall -Irtl/include $(VIQ_RTL) --top-module ooe_tag_pool -GNUM_TAGS=$$tags; \
	  $(VERILATOR) --lint-only -Wall -Irtl/include $(VIQ_RTL) $(VIQ_CHECKERS) --assert \
	    --top-module ooe_tag_pool -GNUM_TAGS=$$tags; \
	  $(SLANG) -q -Werror -Irtl/include $(VIQ_RTL) --top ooe_tag_pool -G NUM_TAGS=$$tags; \
	  $(SLANG) -q -Werror -Irtl/include $(VIQ_RTL) $(VIQ_CHECKERS) --top ooe_tag_pool -G NUM_TAGS=$$tags; \
	  echo "lint clean: ooe_tag_pool NUM_TAGS=$$tags"; \
	  for depth in $(VIQ_DEPTHS); do \
	    $(VERILATOR) --lint-only -Wall -Irtl/include $(VIQ_RTL) --top-module ooe_viq \
	      -GNUM_TAGS=$$tags -GDEPTH=$$depth; \
	    $(VERILATOR) --lint-only -Wall -Irtl/include $(VIQ_RTL) $(VIQ_CHECKERS) --assert \
	      --top-module ooe_viq -GNUM_TAGS=$$tags -GDEPTH=$$depth; \
	    $(SLANG) -q -Werror -Irtl/include $(VIQ_RTL) --top ooe_viq -G NUM_TAGS=$$tags -G DEPTH=$$depth; \
	    $(SLANG) -q -Werror -Irtl/include $(VIQ_RTL) $(VIQ_CHECKERS) --top ooe_viq \
	      -G NUM_TAGS=$$tags -G DEPTH=$$depth; \
	    echo "lint clean: ooe_viq NUM_TAGS=$$tags DEPTH=$$depth"; \
	  done; \
	done; \
	for top in ooe_tag_pool ooe_viq; do \
	  TMPDIR=/tmp $(YOSYS) -q -l $(VIQ_BUILD)/elab_$$top.log \
	    -p "read_verilog -sv -Irtl/include $(VIQ_RTL); hierarchy -top $$top; proc; check -assert"; \
	  ! grep -q "Latch inferred" $(VIQ_BUILD)/elab_$$top.log; \
	  echo "elab clean: $$top"; \
	done

LINT_TARGETS += lint-viq

# UNIT SYNTHESIS
# The flow's synthesis and pre-placement timing of one default slice and the
# pool run as units of syn/units.txt (make synth-viq_int, synth-tag_pool).
# This target is a quick generic Yosys cell count of both.
.PHONY: synth-viq-generic
synth-viq-generic:
	@mkdir -p $(VIQ_BUILD)
	TMPDIR=/tmp $(YOSYS) -q -l $(VIQ_BUILD)/synth_viq.log \
		-p "read_verilog -sv -Irtl/include $(VIQ_RTL); chparam -set DEPTH 24 -set NUM_TAGS 16 ooe_viq; \
		    synth -flatten -top ooe_viq; tee -o $(VIQ_BUILD)/viq.stat stat"
	TMPDIR=/tmp $(YOSYS) -q -l $(VIQ_BUILD)/synth_tag_pool.log \
		-p "read_verilog -sv -Irtl/include $(VIQ_RTL); chparam -set NUM_TAGS 16 ooe_tag_pool; \
		    synth -flatten -top ooe_tag_pool; tee -o $(VIQ_BUILD)/tag_pool.stat stat"
	@for unit in viq tag_pool; do \
	  cells=$$(grep -E '^ +[0-9]+ +cells$$|Number of cells:' $(VIQ_BUILD)/$$unit.stat | tail -1 | grep -oE '[0-9]+' | head -1); \
	  test -n "$$cells" || { echo "no cell count for $$unit"; exit 1; }; \
	  echo "$$unit: $$cells cells"; \
	done
