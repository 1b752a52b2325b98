# ============================================================================
# model.mk : Murphi protocol models of budget exchange
# ============================================================================

MODEL_BUILD   := $(BUILD)/model
MODEL_SRCS    := $(sort $(wildcard $(MVP_ROOT)/dv/model/*.m))
MODEL_NAMES   := $(notdir $(basename $(MODEL_SRCS)))
# A model that runs past five minutes is cut down, never given more time
MODEL_SECONDS ?= 300

.PHONY: model model-tools $(addprefix model-,$(MODEL_NAMES))

model: $(addprefix model-,$(MODEL_NAMES))
	@test -n "$(MODEL_NAMES)" || { echo "model: no model in dv/model"; exit 1; }

model-tools:
	@command -v rumur >/dev/null 2>&1 || { \
	  echo "Installing rumur"; \
	  apt-get update && apt-get install -y --no-install-recommends rumur; }

# The checker prints its verdict and exits non-zero on an error, a deadlock
# or a livelock. A time-out or a missing verdict line fails as well.
$(addprefix model-,$(MODEL_NAMES)): model-%: $(MVP_ROOT)/dv/model/%.m | model-tools
	mkdir -p $(MODEL_BUILD)
	rumur --output $(MODEL_BUILD)/$*.c $<
	$(CC) -std=c11 -O2 -mcx16 -o $(MODEL_BUILD)/$* $(MODEL_BUILD)/$*.c -lpthread
	timeout $(MODEL_SECONDS) $(MODEL_BUILD)/$* > $(MODEL_BUILD)/$*.log 2>&1; \
	  status=$$?; tail -n 25 $(MODEL_BUILD)/$*.log; \
	  if [ $$status -eq 124 ]; then echo "model-$*: did not finish in $(MODEL_SECONDS) s"; exit 1; fi; \
	  if [ $$status -ne 0 ]; then echo "model-$*: checker exit $$status"; exit 1; fi
	grep -q 'No error found' $(MODEL_BUILD)/$*.log \
	  || { echo "model-$*: no verdict in $(MODEL_BUILD)/$*.log"; exit 1; }
