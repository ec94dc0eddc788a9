# ============================================================================
# model.mk : Murphi model of the command link
# ============================================================================

RUMUR       ?= rumur
MODEL_CC    ?= gcc
MODEL_BUILD := $(BUILD)/glk/model
MODEL_FLAGS := --deadlock-detection stuck

# Each variant switches one rule of the link off. The model must then fail
# with the error named, which shows that the property has teeth.
MODEL_VARIANTS := \
  REDUCE_QUEUE:setpoint_above_the_fallback \
  REDUCE_TABLE:setpoint_above_the_fallback \
  FULL_SEQ:ack_taken_for_a_frame \
  SECOND_ACK:expects_no_further_ack

.PHONY: model model-glk

model: model-glk

model-glk:
	@mkdir -p $(MODEL_BUILD)
	$(RUMUR) $(MODEL_FLAGS) --output $(MODEL_BUILD)/glk_link.c model/glk_link.m
	$(MODEL_CC) -O2 -mcx16 -o $(MODEL_BUILD)/glk_link $(MODEL_BUILD)/glk_link.c -lpthread
	$(MODEL_BUILD)/glk_link | tee $(MODEL_BUILD)/glk_link.log | tail -4
	@grep -q "No error found" $(MODEL_BUILD)/glk_link.log
	@set -e; for v in $(MODEL_VARIANTS); do \
	  name=$${v%%:*}; text=$${v#*:}; text=$${text//_/ }; \
	  sed -E "s/^(  $$name +): true;/\1: false;/" model/glk_link.m > $(MODEL_BUILD)/$$name.m; \
	  $(RUMUR) $(MODEL_FLAGS) --output $(MODEL_BUILD)/$$name.c $(MODEL_BUILD)/$$name.m; \
	  $(MODEL_CC) -O2 -mcx16 -o $(MODEL_BUILD)/$$name $(MODEL_BUILD)/$$name.c -lpthread; \
	  if $(MODEL_BUILD)/$$name > $(MODEL_BUILD)/$$name.log 2>&1; then \
	    echo "FAIL variant $$name passed"; exit 1; fi; \
	  grep -q "$$text" $(MODEL_BUILD)/$$name.log || { echo "FAIL variant $$name: other error"; exit 1; }; \
	  echo "variant $$name without its rule: $$text (expected)"; \
	done
