# Protocol models (make model)

MODEL_BUILD := build/model
MODEL_RUMUR := rumur --pack-state off --set-capacity 268435456
MODEL_CC := cc -O2 -mcx16 -pthread
MODEL_TIMEOUT := 300

MODEL_RUNS := commit commit-path sapipe-ob sapipe-ib sapipe-life \
  sapipe-forward sapipe-fence sapipe-scrub

.PHONY: model
model: $(MODEL_RUNS:%=$(MODEL_BUILD)/%.ok)

# configurations: model file, constants set, and for a fix switched off the error it must give
MODEL_OB := OB_SIDE:true IB_SIDE:false
MODEL_IB := DELETES:false RESETS:false
MODEL_LIFE := FULL_LOAD:true IB_HARD:2 IB_SOFT:1

$(MODEL_BUILD)/commit.ok: MODEL_SRC := commit
$(MODEL_BUILD)/commit-path.ok: MODEL_SRC := commit
$(MODEL_BUILD)/commit-path.ok: MODEL_SET := PATH_GUARD:false
$(MODEL_BUILD)/commit-path.ok: MODEL_EXPECT := a move read an entry other than the one its search recorded
$(MODEL_BUILD)/sapipe-%.ok: MODEL_SRC := sapipe
$(MODEL_BUILD)/sapipe-ob.ok: MODEL_SET := $(MODEL_OB)
$(MODEL_BUILD)/sapipe-ib.ok: MODEL_SET := $(MODEL_IB)
$(MODEL_BUILD)/sapipe-life.ok: MODEL_SET := $(MODEL_LIFE)
$(MODEL_BUILD)/sapipe-forward.ok: MODEL_SET := $(MODEL_OB) FORWARD_ALL:false
$(MODEL_BUILD)/sapipe-forward.ok: MODEL_EXPECT := outbound sequence number issued twice
$(MODEL_BUILD)/sapipe-fence.ok: MODEL_SET := $(MODEL_LIFE) RESET_FENCE:false
$(MODEL_BUILD)/sapipe-fence.ok: MODEL_EXPECT := commit accepted for a packet not checked on this SA
$(MODEL_BUILD)/sapipe-scrub.ok: MODEL_SET := $(MODEL_IB) SCRUB_EVENTS:false
$(MODEL_BUILD)/sapipe-scrub.ok: MODEL_EXPECT := liveness property "limit events are raised" violated

# A run passes only if the verifier finishes with no error; a run with a fix
# switched off passes only if it stops on exactly its expected error.
$(MODEL_BUILD)/%.ok: model/commit.m model/sapipe.m model/model.mk
	@mkdir -p $(@D)
	sed -e '' $(foreach o,$(MODEL_SET),-e 's/^  $(firstword $(subst :, ,$(o))): .*;$$/  $(subst :,: ,$(o));/') \
	  model/$(MODEL_SRC).m > $(@D)/$*.m
	$(foreach o,$(MODEL_SET),grep -qx '  $(subst :,: ,$(o));' $(@D)/$*.m &&) true
	$(MODEL_RUMUR) --threads $(if $(MODEL_EXPECT),1,2) $(@D)/$*.m -o $(@D)/$*.c
	$(MODEL_CC) $(@D)/$*.c -o $(@D)/$*
	@rc=0; timeout $(MODEL_TIMEOUT) $(@D)/$* > $(@D)/$*.log 2>&1 || rc=$$?; \
	  echo "$*: $$(grep -h 'rules fired in' $(@D)/$*.log | tr -s ' \t' ' ')"; \
	  if [ -n '$(MODEL_EXPECT)' ]; then \
	    test $$rc = 1 && grep -qF '$(MODEL_EXPECT)' $(@D)/$*.log; \
	  else \
	    test $$rc = 0 && grep -q 'No error found' $(@D)/$*.log; \
	  fi || { echo "$*: unexpected result (exit $$rc), see $(@D)/$*.log"; exit 1; }
	@touch $@
