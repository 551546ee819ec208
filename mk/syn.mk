BUILD_DIR ?= build
FLOW_HOME ?= /opt/orfs/flow
SYN_BUILD := $(abspath $(BUILD_DIR))/syn
SYN_CORES ?= 2
SYN_CONFIG := $(CURDIR)/syn/ooe_config.mk
SYN_UNITS := $(shell awk '!/^\#/ && NF { print $$1 }' syn/units.txt)

# The load-store unit is synthesized as a whole for its figure only, because
# its queues are placed as units of their own.
SYN_ONLY_UNITS := lsu
PNR_UNITS := $(filter-out $(SYN_ONLY_UNITS),$(SYN_UNITS))

# Units run one after another, whatever -j is given, to bound memory.
.NOTPARALLEL: synth pnr

.PHONY: synth pnr synth-core $(addprefix synth-,$(SYN_UNITS)) $(addprefix pnr-,$(SYN_UNITS))

# UNIT FIELDS
syn_top = $(shell awk '$$1 == "$(1)" { print $$2 }' syn/units.txt)
syn_lists = rtl/common/common.f $(addprefix rtl/,$(shell awk '$$1 == "$(1)" { gsub(",", " ", $$3); print $$3 }' syn/units.txt))
syn_params = $(shell awk '$$1 == "$(1)" && $$4 != "-" { gsub(",", " ", $$4); gsub("=", " ", $$4); print $$4 }' syn/units.txt)
# SYN_BOXES given on the command line replaces the unit's black boxes, for a
# reduced-size run whose children have no netlist at that size.
ifeq ($(origin SYN_BOXES),command line)
syn_blackboxes = $(SYN_BOXES)
else
syn_blackboxes = $(shell awk '$$1 == "$(1)" && $$5 != "-" { gsub(",", " ", $$5); print $$5 }' syn/units.txt)
endif

# BLACK-BOX NETLISTS
# The timing run reads each black box from the netlist of a unit whose top it
# is: the one named after the parent (iq_int1_matrix for iq_int1), because
# parameters differ between parents, or else the first one. The unit list
# places those units ahead of their parents, so make synth builds them first.
syn_box_unit = $(shell awk '!/^\#/ && $$2 == "$(2)" { if (!first) first = $$1; if (index($$1, "$(1)_") == 1 && !own) own = $$1 } END { print (own ? own : first) }' syn/units.txt)
syn_box_netlist = $(SYN_BUILD)/$(1)/results/asap7/$(1)/base/1_2_yosys.v
syn_box_netlists = $(foreach box,$(call syn_blackboxes,$(1)),$(call syn_box_netlist,$(call syn_box_unit,$(1),$(box))))

# The flow's database step links the netlist against LEF masters, and a black
# box has none until it is a macro of its own, so such a unit stops at the netlist.
syn_target = $(if $(call syn_blackboxes,$(1)),results/asap7/$(call syn_name,$(1))/base/1_2_yosys.v,synth)

# A run at reduced size gives SYN_PARAMS (NAME=VALUE ...) in place of the
# unit's parameters, and its folder and design name carry them.
ifneq ($(SYN_PARAMS),)
syn_params = $(subst =, ,$(SYN_PARAMS))
syn_name = $(1)_$(subst $(space),_,$(subst =,,$(SYN_PARAMS)))
else
syn_name = $(1)
endif
empty :=
space := $(empty) $(empty)

# The flow runs in the unit's build folder. MAKEFLAGS is cleared so that a -j
# given to this make does not reach the flow's own make.
syn_flow = mkdir -p $(SYN_BUILD)/$(1) && cd $(SYN_BUILD)/$(1) && \
  env -u MAKEFLAGS -u MAKELEVEL TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(SYN_CONFIG) NUM_CORES=$(SYN_CORES) \
  OOE_ROOT=$(CURDIR) OOE_UNIT=$(1) OOE_TOP=$(2) \
  OOE_FILES="$(shell syn/ooe_flist.sh $(CURDIR) $(3))" \
  OOE_PARAMS="$(4)" SYNTH_BLACKBOXES="$(5)"

# ---------------------------------------------------------------------------
# SYNTHESIS
# ---------------------------------------------------------------------------
# Each unit is synthesized by the flow's own synthesis step and then timed at
# the slow corner by OpenSTA, which writes sta.rpt beside the flow folders.
synth: $(addprefix synth-,$(SYN_UNITS)) synth-core
	@syn/ooe_summary.sh $(SYN_BUILD) $(SYN_UNITS) core

$(addprefix synth-,$(SYN_UNITS)): synth-%:
	$(call syn_flow,$(call syn_name,$*),$(call syn_top,$*),$(call syn_lists,$*),$(call syn_params,$*),$(call syn_blackboxes,$*)) $(call syn_target,$*) > $(SYN_BUILD)/$(call syn_name,$*).synth.log 2>&1 \
	  || { tail -n 30 $(SYN_BUILD)/$(call syn_name,$*).synth.log; exit 1; }
	$(call syn_flow,$(call syn_name,$*),$(call syn_top,$*),$(call syn_lists,$*),$(call syn_params,$*),$(call syn_blackboxes,$*)) \
	  OOE_PRE_PLACEMENT=1 OOE_STA_REPORT=$(SYN_BUILD)/$(call syn_name,$*)/sta.rpt \
	  OOE_BLACKBOX_NETLISTS="$(call syn_box_netlists,$*)" \
	  RUN_SCRIPT=$(CURDIR)/syn/ooe_sta.tcl RUN_LOG_NAME_STEM=sta run > $(SYN_BUILD)/$(call syn_name,$*).sta.log 2>&1 \
	  || { tail -n 30 $(SYN_BUILD)/$(call syn_name,$*).sta.log; exit 1; }
	@head -n 3 $(SYN_BUILD)/$(call syn_name,$*)/sta.rpt

synth-core:
	$(call syn_flow,core,ooe_core,rtl/ooe_core.f,) synth > $(SYN_BUILD)/core.synth.log 2>&1 \
	  || { tail -n 30 $(SYN_BUILD)/core.synth.log; exit 1; }
	$(call syn_flow,core,ooe_core,rtl/ooe_core.f,) \
	  OOE_PRE_PLACEMENT=1 OOE_STA_REPORT=$(SYN_BUILD)/core/sta.rpt \
	  RUN_SCRIPT=$(CURDIR)/syn/ooe_sta.tcl RUN_LOG_NAME_STEM=sta run > $(SYN_BUILD)/core.sta.log 2>&1 \
	  || { tail -n 30 $(SYN_BUILD)/core.sta.log; exit 1; }
	@head -n 3 $(SYN_BUILD)/core/sta.rpt

# ---------------------------------------------------------------------------
# PLACE AND ROUTE
# ---------------------------------------------------------------------------
# One unit at a time, each to a routed layout, then the sign-off checks on the
# final database: every net routed, no router DRC violation, and no negative
# setup or hold slack at WC and BC.
pnr:
	@for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit || exit 1; \
	done

$(addprefix pnr-,$(SYN_UNITS)): pnr-%:
	$(call syn_flow,$(call syn_name,$*),$(call syn_top,$*),$(call syn_lists,$*),$(call syn_params,$*),$(call syn_blackboxes,$*)) finish > $(SYN_BUILD)/$(call syn_name,$*).pnr.log 2>&1 \
	  || { tail -n 30 $(SYN_BUILD)/$(call syn_name,$*).pnr.log; exit 1; }
	$(call syn_flow,$(call syn_name,$*),$(call syn_top,$*),$(call syn_lists,$*),$(call syn_params,$*),$(call syn_blackboxes,$*)) \
	  OOE_SIGNOFF_REPORT=$(SYN_BUILD)/$(call syn_name,$*)/signoff.rpt \
	  RUN_SCRIPT=$(CURDIR)/syn/ooe_signoff.tcl RUN_LOG_NAME_STEM=signoff run > $(SYN_BUILD)/$(call syn_name,$*).signoff.log 2>&1 \
	  || { tail -n 30 $(SYN_BUILD)/$(call syn_name,$*).signoff.log; exit 1; }
	@cat $(SYN_BUILD)/$(call syn_name,$*)/signoff.rpt
