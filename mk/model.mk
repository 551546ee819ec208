# MURPHI MODELS OF THE REPLAY PROTOCOL

BUILD_DIR ?= build
MODEL_DIR := $(BUILD_DIR)/model
RUMUR ?= rumur
MODEL_CC ?= cc
MODEL_CFLAGS ?= -std=c11 -O2 -mcx16
MODEL_THREADS ?= 2
MODEL_TIMEOUT ?= 300
MODEL_NAMES := messages pipeline

# fault runs, one review fix removed per run (fault name, model, switches)
MODEL_FAULTS := \
  pipeline-R1:pipeline:FIX_R1 \
  pipeline-R2:pipeline:FIX_R2 \
  pipeline-R3:pipeline:FIX_R3 \
  pipeline-R5:pipeline:FIX_R5,FIX_C \
  pipeline-R7:pipeline:FIX_R7 \
  pipeline-R8:pipeline:FIX_R8 \
  pipeline-a:pipeline:FIX_A \
  pipeline-b:pipeline:FIX_B \
  pipeline-c:pipeline:FIX_C \
  pipeline-W:pipeline:FIX_W,FIX_S2 \
  pipeline-S2:pipeline:FIX_S2 \
  messages-R1:messages:FIX_R1 \
  messages-R2:messages:FIX_R2 \
  messages-R5:messages:FIX_R5,FIX_C \
  messages-R8:messages:FIX_R8

.PHONY: model model-messages model-pipeline model-faults model-tool

model: model-messages model-pipeline

model-tool:
	@command -v $(RUMUR) >/dev/null || { echo "model: $(RUMUR) not found (apt package rumur)"; exit 1; }

$(MODEL_NAMES:%=model-%): model-%: model-tool
	@mkdir -p $(MODEL_DIR)
	$(RUMUR) --deadlock-detection off --threads $(MODEL_THREADS) \
	  --output $(MODEL_DIR)/ooe_replay_$*.c model/ooe_replay_$*.m
	$(MODEL_CC) $(MODEL_CFLAGS) -o $(MODEL_DIR)/ooe_replay_$* \
	  $(MODEL_DIR)/ooe_replay_$*.c -lpthread
	@start=$$(date +%s); \
	timeout $(MODEL_TIMEOUT) $(MODEL_DIR)/ooe_replay_$* > $(MODEL_DIR)/ooe_replay_$*.log 2>&1; \
	rc=$$?; end=$$(date +%s); \
	grep -E "states, .* rules fired" $(MODEL_DIR)/ooe_replay_$*.log; \
	echo "model-$*: exit $$rc, $$((end - start)) s"; \
	test $$rc -eq 0 && grep -q "No error found" $(MODEL_DIR)/ooe_replay_$*.log || \
	  { echo "model-$*: FAILED, see $(MODEL_DIR)/ooe_replay_$*.log"; exit 1; }

# Each fault run must end in an error trace.
model-faults: model-tool
	@mkdir -p $(MODEL_DIR)
	@fail=0; for f in $(MODEL_FAULTS); do \
	  name=$${f%%:*}; rest=$${f#*:}; model=$${rest%%:*}; switches=$${rest#*:}; \
	  src=$(MODEL_DIR)/fault_$$name.m; cp model/ooe_replay_$$model.m $$src; \
	  for s in $$(echo $$switches | tr , ' '); do \
	    sed -i "s/^  $$s: true;/  $$s: false;/" $$src; \
	    grep -q "^  $$s: false;" $$src || { echo "$$name: no switch $$s"; fail=1; }; \
	  done; \
	  $(RUMUR) --deadlock-detection off --threads $(MODEL_THREADS) \
	    --output $(MODEL_DIR)/fault_$$name.c $$src && \
	  $(MODEL_CC) $(MODEL_CFLAGS) -o $(MODEL_DIR)/fault_$$name \
	    $(MODEL_DIR)/fault_$$name.c -lpthread || { fail=1; continue; }; \
	  timeout $(MODEL_TIMEOUT) $(MODEL_DIR)/fault_$$name > $(MODEL_DIR)/fault_$$name.log 2>&1; \
	  if grep -q "error(s) found" $(MODEL_DIR)/fault_$$name.log; then \
	    msg=$$(grep -A2 "error trace for the error" $(MODEL_DIR)/fault_$$name.log | sed -n 3p | sed 's/^[[:space:]]*//'); \
	    echo "$$name: caught: $$msg"; \
	  else \
	    echo "$$name: NOT CAUGHT"; fail=1; \
	  fi; \
	done; exit $$fail
