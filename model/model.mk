MODEL_BUILD := $(abspath $(if $(BUILD),$(BUILD),build)/model)
MODEL_RUMUR ?= rumur
MODEL_CC ?= cc
MODEL_RUMUR_FLAGS := --deadlock-detection stuck --colour off --threads 3
MODEL_CFLAGS := -O2 -mcx16
MODEL_LDLIBS := -lpthread

MODEL_NAMES := sync_protocol tlb_pipeline

# variants that undo one decision each, with the properties (extended regular expression) they must break
MODEL_VARIANTS := \
  sync_protocol.FLIP_KEEPS_HELD \
  sync_protocol.REPLAY_LOOKS_UP \
  sync_protocol.COMMANDS_FIRST \
  sync_protocol.MERGE_BY_PAGE \
  sync_protocol.RING_RESUME_ONLY \
  sync_protocol.RECORD_BEFORE_RESPONSE \
  sync_protocol.NO_EARLY_PRGR \
  sync_protocol.PRGR_WAITS_FULL \
  sync_protocol.SYNC_IGNORES_PRQ \
  sync_protocol.EARLY_STALE_CHECK \
  tlb_pipeline.FORCED_FILL_FIRST \
  tlb_pipeline.NO_PIN_ENTRY \
  tlb_pipeline.HOLD_READ_DATA \
  tlb_pipeline.NO_HELD_UPDATE \
  tlb_pipeline.HELD_ONE_CYCLE \
  tlb_pipeline.NO_FILL_FORWARD \
  tlb_pipeline.NO_FILL_MERGE \
  tlb_pipeline.NO_FILL_HOLD \
  tlb_pipeline.NO_PIN_CLASH

MODEL_EXPECT.sync_protocol.FLIP_KEEPS_HELD := old frame used after its SYNC completed
MODEL_EXPECT.sync_protocol.REPLAY_LOOKS_UP := liveness property "context misses complete" violated
MODEL_EXPECT.sync_protocol.COMMANDS_FIRST := liveness property "context misses complete" violated
MODEL_EXPECT.sync_protocol.MERGE_BY_PAGE := write issued through a read-only translation|fault reported for an access that the page table allowed
MODEL_EXPECT.sync_protocol.RING_RESUME_ONLY := deadlock
MODEL_EXPECT.sync_protocol.RECORD_BEFORE_RESPONSE := RESUME for a transaction that is not stalled
MODEL_EXPECT.sync_protocol.NO_EARLY_PRGR := deadlock
MODEL_EXPECT.sync_protocol.PRGR_WAITS_FULL := deadlock
MODEL_EXPECT.sync_protocol.SYNC_IGNORES_PRQ := record of a device after the SYNC that disabled its page requests
MODEL_EXPECT.sync_protocol.EARLY_STALE_CHECK := record of a device after the SYNC that disabled its page requests
MODEL_EXPECT.tlb_pipeline.FORCED_FILL_FIRST := scan got no sram cycle in four
MODEL_EXPECT.tlb_pipeline.NO_PIN_ENTRY := fill that serves a waiting PIN dropped
MODEL_EXPECT.tlb_pipeline.HOLD_READ_DATA := lookup behind an invalidation hit the entry it covers
MODEL_EXPECT.tlb_pipeline.NO_HELD_UPDATE := victim bits differ from the row of the head set
MODEL_EXPECT.tlb_pipeline.HELD_ONE_CYCLE := victim bits differ from the row of the head set
MODEL_EXPECT.tlb_pipeline.NO_FILL_FORWARD := victim bits differ from the row of the head set
MODEL_EXPECT.tlb_pipeline.NO_FILL_MERGE := entry cleared by an invalidation valid again|PIN answered OK lost its entry
MODEL_EXPECT.tlb_pipeline.NO_FILL_HOLD := PIN answered OK lost its entry
MODEL_EXPECT.tlb_pipeline.NO_PIN_CLASH := PIN answered OK lost its entry

# alternatives that the design may take either way, each of which must run clean
MODEL_ALTERNATIVES := tlb_pipeline.CLEAR_BEATS_FILL tlb_pipeline.FORCE_ONLY_WHEN_FULL

.PHONY: model model-variants model-tool

model-tool:
	@command -v $(MODEL_RUMUR) > /dev/null || { echo "model: $(MODEL_RUMUR) not found (Debian package rumur)" >&2; exit 1; }
	@command -v $(MODEL_CC) > /dev/null || { echo "model: $(MODEL_CC) not found" >&2; exit 1; }

$(MODEL_BUILD):
	@mkdir -p $@

# verifier source and binary of one model file
define model_verifier
$(MODEL_BUILD)/$(1).c: $(2) | $(MODEL_BUILD) model-tool
	$$(MODEL_RUMUR) $$(MODEL_RUMUR_FLAGS) --output $$@ $$<

$(MODEL_BUILD)/$(1).bin: $(MODEL_BUILD)/$(1).c
	$$(MODEL_CC) $$(MODEL_CFLAGS) -o $$@ $$< $$(MODEL_LDLIBS)
endef

$(foreach name,$(MODEL_NAMES),$(eval $(call model_verifier,$(name),model/$(name).m)))

define model_variant
$(MODEL_BUILD)/$(1).m: model/$(basename $(1)).m | $(MODEL_BUILD)
	sed 's/^\(  $(subst .,,$(suffix $(1))) :\) false;/\1 true;/' $$< > $$@
	grep -q '^  $(subst .,,$(suffix $(1))) : true;' $$@

$(call model_verifier,$(1),$(MODEL_BUILD)/$(1).m)
endef

$(foreach variant,$(MODEL_VARIANTS) $(MODEL_ALTERNATIVES),$(eval $(call model_variant,$(variant))))

# the models as specified must run clean
model: $(foreach name,$(MODEL_NAMES),$(MODEL_BUILD)/$(name).bin) model-case1
	@for name in $(MODEL_NAMES); do \
	  start=$$(date +%s); \
	  status=0; \
	  $(MODEL_BUILD)/$$name.bin > $(MODEL_BUILD)/$$name.log 2>&1 || status=$$?; \
	  seconds=$$(( $$(date +%s) - start )); \
	  explored=$$(grep -E 'states, [0-9]+ rules fired' $(MODEL_BUILD)/$$name.log | tail -n 1 | sed 's/^[[:space:]]*//' || true); \
	  if [ $$status -ne 0 ] || ! grep -q 'No error found' $(MODEL_BUILD)/$$name.log; then \
	    echo "model: $$name FAILED after $${seconds}s (see $(MODEL_BUILD)/$$name.log)" >&2; \
	    exit 1; \
	  fi; \
	  echo "model: $$name clean, $$explored (wall $${seconds}s)"; \
	done

# a variant passes when rumur reports exactly the property that its decision protects
define model_variant_run
.PHONY: model-run-$(1)
model-run-$(1): $(MODEL_BUILD)/$(1).bin
	@status=0; \
	$(MODEL_BUILD)/$(1).bin > $(MODEL_BUILD)/$(1).log 2>&1 || status=$$$$?; \
	explored=$$$$(grep -E 'states, [0-9]+ rules fired' $(MODEL_BUILD)/$(1).log | tail -n 1 | sed 's/^[[:space:]]*//' || true); \
	if [ $$$$status -eq 0 ] || ! grep -qE '$$(MODEL_EXPECT.$(1))' $(MODEL_BUILD)/$(1).log; then \
	  echo 'model: $(1) did not show: $$(MODEL_EXPECT.$(1))' "(see $(MODEL_BUILD)/$(1).log)" >&2; \
	  exit 1; \
	fi; \
	found=$$$$(grep -oE '$$(MODEL_EXPECT.$(1))' $(MODEL_BUILD)/$(1).log | head -n 1 || true); \
	echo "model: $(1) shows: $$$$found, $$$$explored"
endef

$(foreach variant,$(MODEL_VARIANTS),$(eval $(call model_variant_run,$(variant))))

define model_alternative_run
.PHONY: model-run-$(1)
model-run-$(1): $(MODEL_BUILD)/$(1).bin
	@status=0; \
	$(MODEL_BUILD)/$(1).bin > $(MODEL_BUILD)/$(1).log 2>&1 || status=$$$$?; \
	explored=$$$$(grep -E 'states, [0-9]+ rules fired' $(MODEL_BUILD)/$(1).log | tail -n 1 | sed 's/^[[:space:]]*//' || true); \
	if [ $$$$status -ne 0 ] || ! grep -q 'No error found' $(MODEL_BUILD)/$(1).log; then \
	  echo "model: $(1) FAILED (see $(MODEL_BUILD)/$(1).log)" >&2; \
	  exit 1; \
	fi; \
	echo "model: $(1) clean, $$$$explored"
endef

$(foreach variant,$(MODEL_ALTERNATIVES),$(eval $(call model_alternative_run,$(variant))))

.PHONY: model-case1
model-case1: model-run-sync_protocol.FLIP_KEEPS_HELD

model-variants: $(foreach variant,$(MODEL_VARIANTS) $(MODEL_ALTERNATIVES),model-run-$(variant))
