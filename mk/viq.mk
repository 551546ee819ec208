# VERIFICATION ISSUE QUEUE AND TAG POOL
# Lint over the tag-count and depth end points.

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
	    -p "read_verilog -sv -Irtl/include $(VIQ_RTL); hierarchy -top $$top; proc; check -assert; \
	        select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; select -assert-none a:init"; \
	  echo "elab clean: $$top"; \
	done

LINT_TARGETS += lint-viq

# UNIT SYNTHESIS
# The default slice and the pool are units of syn/units.txt, so mk/syn.mk
# synthesizes and times them: make synth-viq_int synth-tag_pool.
