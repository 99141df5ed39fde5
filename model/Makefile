BUILD ?= ../build/model
RUMUR ?= rumur
CC ?= cc
CFLAGS ?= -O2 -mcx16
LIMIT ?= 300
THREADS ?= 2

RUMURFLAGS := --colour off --deadlock-detection stuck --threads $(THREADS)

.PHONY: all msg msg-requester msg-older pipe pipe-local pipe-remote pipe-kept-local \
        pipe-kept-remote pipe-kept-older pipe-scrub pipe-scrub-fault pipe-tagscrub \
        pipe-tagscrub-remote pipe-tagscrub-fault pipe-retire pipe-retire-drain \
        pipe-retire-drain-remote pipe-retire-drain-lost pipe-retire-drain-fault \
        pipe-retire-stuck pipe-retire-stuck-remote pipe-retire-stuck-fault pipe-copy-local \
        pipe-copy-remote pipe-copy-fault clean
.SECONDARY:

all: msg pipe

msg: msg-requester msg-older

msg-requester: $(BUILD)/ewh_msg_requester
	@$(call check,ewh_msg_requester)

msg-older: $(BUILD)/ewh_msg_older
	@$(call check,ewh_msg_older)

pipe: pipe-local pipe-remote pipe-kept-local pipe-kept-remote pipe-kept-older pipe-scrub \
      pipe-scrub-fault pipe-tagscrub pipe-tagscrub-remote pipe-tagscrub-fault pipe-retire \
      pipe-retire-drain pipe-retire-drain-remote pipe-retire-drain-lost \
      pipe-retire-drain-fault pipe-retire-stuck pipe-retire-stuck-remote pipe-retire-stuck-fault \
      pipe-copy-local pipe-copy-remote pipe-copy-fault

pipe-local: $(BUILD)/ewh_pipe_local
	@$(call check,ewh_pipe_local)

pipe-remote: $(BUILD)/ewh_pipe_remote
	@$(call check,ewh_pipe_remote)

pipe-kept-local: $(BUILD)/ewh_pipe_kept_local
	@$(call check,ewh_pipe_kept_local)

pipe-kept-remote: $(BUILD)/ewh_pipe_kept_remote
	@$(call check,ewh_pipe_kept_remote)

pipe-kept-older: $(BUILD)/ewh_pipe_kept_older
	@$(call check,ewh_pipe_kept_older)

pipe-scrub: $(BUILD)/ewh_pipe_scrub
	@$(call check,ewh_pipe_scrub)

# the scrub run without the install's cancel of a scrub in flight, which must
# stop at the DR-38 check
pipe-scrub-fault: $(BUILD)/ewh_pipe_scrub_fault
	@$(call check-fault,ewh_pipe_scrub_fault,scrub applied an error found before an install of its way)

pipe-tagscrub: $(BUILD)/ewh_pipe_tagscrub
	@$(call check,ewh_pipe_tagscrub)

pipe-tagscrub-remote: $(BUILD)/ewh_pipe_tagscrub_remote
	@$(call check,ewh_pipe_tagscrub_remote)

# the tag scrub run without the install's cancel of a tag scrub in flight,
# which must stop at the DR-38 check
pipe-tagscrub-fault: $(BUILD)/ewh_pipe_tagscrub_fault
	@$(call check-fault,ewh_pipe_tagscrub_fault,tag scrub wrote back a tag read before an install)

pipe-retire: $(BUILD)/ewh_pipe_retire
	@$(call check,ewh_pipe_retire)

pipe-retire-drain: $(BUILD)/ewh_pipe_retire_drain
	@$(call check,ewh_pipe_retire_drain)

pipe-retire-drain-remote: $(BUILD)/ewh_pipe_retire_drain_remote
	@$(call check,ewh_pipe_retire_drain_remote)

# the drain run with a second bit in the stuck copy, which the tag scrub
# clears before the pin
pipe-retire-drain-lost: $(BUILD)/ewh_pipe_retire_drain_lost
	@$(call check,ewh_pipe_retire_drain_lost)

# the drain run without the pinned tag, which must stop at the check that
# every committed drain ends
pipe-retire-drain-fault: $(BUILD)/ewh_pipe_retire_drain_fault
	@$(call check-fault,ewh_pipe_retire_drain_fault,liveness property "committed drains end" violated)

pipe-retire-stuck: $(BUILD)/ewh_pipe_retire_stuck
	@$(call check,ewh_pipe_retire_stuck)

pipe-retire-stuck-remote: $(BUILD)/ewh_pipe_retire_stuck_remote
	@$(call check,ewh_pipe_retire_stuck_remote)

# the two-bit run with the retire's tag taken from the control copy alone,
# which must stop at the bound of one scrub and one retire
pipe-retire-stuck-fault: $(BUILD)/ewh_pipe_retire_stuck_fault
	@$(call check-fault,ewh_pipe_retire_stuck_fault,tag error outlived one scrub and one retire)

pipe-copy-local: $(BUILD)/ewh_pipe_copy_local
	@$(call check,ewh_pipe_copy_local)

pipe-copy-remote: $(BUILD)/ewh_pipe_copy_remote
	@$(call check,ewh_pipe_copy_remote)

# the copy run of snoops with a waiting copy ended only by an abort, which
# must stop at the check of W bits
pipe-copy-fault: $(BUILD)/ewh_pipe_copy_fault
	@$(call check-fault,ewh_pipe_copy_fault,W bit of a running or draining transaction)

# one policy a run, chosen by the constant Runs of the message model
$(BUILD)/ewh_msg_requester.m: ewh_msg.m
	@mkdir -p $(BUILD)
	sed 's/^  Runs: [0-9];$$/  Runs: 0;/' $< > $@

$(BUILD)/ewh_msg_older.m: ewh_msg.m
	@mkdir -p $(BUILD)
	sed 's/^  Runs: [0-9];$$/  Runs: 1;/' $< > $@

# local conflicts, or snoops beside transactional accesses, chosen by Scope,
# then the policy, the kept lines, the interrupts, the data scrub, the tag
# runs, the waiting WriteClean copies and the committed drain
pipe = sed -e 's/^  Scope: [0-9];$$/  Scope: $(1);/' -e 's/^  Older: [0-9];$$/  Older: $(2);/' \
  -e 's/^  Keep: [0-9];$$/  Keep: $(3);/' -e 's/^  Interrupts: [0-9];$$/  Interrupts: $(4);/' \
  -e 's/^  Scrub: [0-9];$$/  Scrub: $(5);/' -e 's/^  Tags: [0-9];$$/  Tags: $(6);/' \
  -e 's/^  Pending: [0-9];$$/  Pending: $(7);/' -e 's/^  Drain: [0-9];$$/  Drain: $(8);/' \
  $(9) $< > $@

$(BUILD)/ewh_pipe_local.m: ewh_pipe.m
	@mkdir -p $(BUILD)
	$(call pipe,0,1,0,1,0,0,0,0)

$(BUILD)/ewh_pipe_remote.m: ewh_pipe.m
	@mkdir -p $(BUILD)
	$(call pipe,1,1,0,1,0,0,0,0)

$(BUILD)/ewh_pipe_kept_local.m: ewh_pipe.m
	@mkdir -p $(BUILD)
	$(call pipe,0,0,1,1,0,0,0,0)

$(BUILD)/ewh_pipe_kept_remote.m: ewh_pipe.m
	@mkdir -p $(BUILD)
	$(call pipe,1,0,1,1,0,0,0,0)

$(BUILD)/ewh_pipe_kept_older.m: ewh_pipe.m
	@mkdir -p $(BUILD)
	$(call pipe,0,1,1,0,0,0,0,0)

$(BUILD)/ewh_pipe_scrub.m: ewh_pipe.m
	@mkdir -p $(BUILD)
	$(call pipe,0,0,0,1,1,0,0,0)

$(BUILD)/ewh_pipe_scrub_fault.m: ewh_pipe.m
	@mkdir -p $(BUILD)
	$(call pipe,0,0,0,1,1,0,0,0,-e 's/^    interlock := installNow;$$/    interlock := false;/')
	grep -q '^    interlock := false;$$' $@

$(BUILD)/ewh_pipe_tagscrub.m: ewh_pipe.m
	@mkdir -p $(BUILD)
	$(call pipe,0,0,0,0,0,1,0,0)

$(BUILD)/ewh_pipe_tagscrub_remote.m: ewh_pipe.m
	@mkdir -p $(BUILD)
	$(call pipe,1,0,0,1,0,1,0,0)

$(BUILD)/ewh_pipe_tagscrub_fault.m: ewh_pipe.m
	@mkdir -p $(BUILD)
	$(call pipe,0,0,0,0,0,1,0,0,-e 's/^    tagInterlock := installNow;$$/    tagInterlock := false;/')
	grep -q '^    tagInterlock := false;$$' $@

# without the pinned tag, which the drain runs check, to stay within the
# limit
$(BUILD)/ewh_pipe_retire.m: ewh_pipe.m
	@mkdir -p $(BUILD)
	$(call pipe,0,0,0,0,0,2,0,0,-e 's/^  Pinned: [0-9];$$/  Pinned: 0;/')
	grep -q '^  Pinned: 0;$$' $@

$(BUILD)/ewh_pipe_retire_drain.m: ewh_pipe.m
	@mkdir -p $(BUILD)
	$(call pipe,0,0,0,0,0,2,0,1)

$(BUILD)/ewh_pipe_retire_drain_remote.m: ewh_pipe.m
	@mkdir -p $(BUILD)
	$(call pipe,1,0,0,1,0,2,0,1)

$(BUILD)/ewh_pipe_retire_drain_lost.m: ewh_pipe.m
	@mkdir -p $(BUILD)
	$(call pipe,0,0,0,0,0,2,0,2)

$(BUILD)/ewh_pipe_retire_drain_fault.m: ewh_pipe.m
	@mkdir -p $(BUILD)
	$(call pipe,0,0,0,0,0,2,0,1,-e 's/^  Pinned: [0-9];$$/  Pinned: 0;/')
	grep -q '^  Pinned: 0;$$' $@

# one or two stuck bits in the control copy, two of which leave it
# uncorrectable after every write
stuck := -e 's/^  StuckBits: [0-9];$$/  StuckBits: 2;/'

$(BUILD)/ewh_pipe_retire_stuck.m: ewh_pipe.m
	@mkdir -p $(BUILD)
	$(call pipe,0,0,0,0,0,2,0,1,$(stuck))
	grep -q '^  StuckBits: 2;$$' $@

$(BUILD)/ewh_pipe_retire_stuck_remote.m: ewh_pipe.m
	@mkdir -p $(BUILD)
	$(call pipe,1,0,0,1,0,2,0,1,$(stuck))
	grep -q '^  StuckBits: 2;$$' $@

$(BUILD)/ewh_pipe_retire_stuck_fault.m: ewh_pipe.m
	@mkdir -p $(BUILD)
	$(call pipe,0,0,0,0,0,2,0,1,$(stuck) -e 's/^  LoadTags: [0-9];$$/  LoadTags: 0;/')
	grep -q '^  StuckBits: 2;$$' $@
	grep -q '^  LoadTags: 0;$$' $@

$(BUILD)/ewh_pipe_copy_local.m: ewh_pipe.m
	@mkdir -p $(BUILD)
	$(call pipe,0,0,0,1,0,0,1,0)

$(BUILD)/ewh_pipe_copy_remote.m: ewh_pipe.m
	@mkdir -p $(BUILD)
	$(call pipe,1,0,0,1,0,0,1,0)

$(BUILD)/ewh_pipe_copy_fault.m: ewh_pipe.m
	@mkdir -p $(BUILD)
	$(call pipe,1,0,0,1,0,0,1,0,-e 's/^    copyEnds := owned.*commitPoint.*;$$/    copyEnds := false;/')
	grep -q '^    copyEnds := false;$$' $@

$(BUILD)/%.c: $(BUILD)/%.m
	$(RUMUR) $(RUMURFLAGS) --output $@ $<

$(BUILD)/%: $(BUILD)/%.c
	$(CC) $(CFLAGS) -o $@ $< -lpthread

# A run passes only if the verifier exits cleanly within the limit and
# reports no error. Every cover that is never reached counts as an error.
define check
echo "$(1): running, limit $(LIMIT) s"; \
start=$$(date +%s); \
timeout $(LIMIT) $(BUILD)/$(1) > $(BUILD)/$(1).log 2>&1; \
status=$$?; \
end=$$(date +%s); \
grep -A2 '^State Space Explored' $(BUILD)/$(1).log | tail -1 | sed 's/^[[:space:]]*/$(1): /'; \
echo "$(1): $$((end - start)) s wall clock"; \
if [ $$status -eq 124 ]; then \
  echo "$(1): FAILED, time limit reached"; exit 1; \
fi; \
if [ $$status -ne 0 ] || ! grep -q 'No error found' $(BUILD)/$(1).log; then \
  grep -A2 'error trace for' $(BUILD)/$(1).log; \
  grep 'not hit' $(BUILD)/$(1).log; \
  echo "$(1): FAILED, see $(BUILD)/$(1).log"; exit 1; \
fi; \
echo "$(1): passed"
endef

# A planted fault passes only if its run stops within the limit at the named
# error.
define check-fault
echo "$(1): running, limit $(LIMIT) s"; \
start=$$(date +%s); \
timeout $(LIMIT) $(BUILD)/$(1) > $(BUILD)/$(1).log 2>&1; \
status=$$?; \
end=$$(date +%s); \
grep -A2 '^State Space Explored' $(BUILD)/$(1).log | tail -1 | sed 's/^[[:space:]]*/$(1): /'; \
echo "$(1): $$((end - start)) s wall clock"; \
if [ $$status -eq 124 ]; then \
  echo "$(1): FAILED, time limit reached"; exit 1; \
fi; \
if ! grep -q '$(2)' $(BUILD)/$(1).log; then \
  echo "$(1): FAILED, the fault was not found, see $(BUILD)/$(1).log"; exit 1; \
fi; \
echo "$(1): passed, the fault was found"
endef

clean:
	rm -f $(foreach model,ewh_msg_requester ewh_msg_older ewh_pipe_local ewh_pipe_remote \
	  ewh_pipe_kept_local ewh_pipe_kept_remote ewh_pipe_kept_older ewh_pipe_scrub \
	  ewh_pipe_scrub_fault ewh_pipe_tagscrub ewh_pipe_tagscrub_remote ewh_pipe_tagscrub_fault \
	  ewh_pipe_retire ewh_pipe_retire_drain ewh_pipe_retire_drain_remote \
	  ewh_pipe_retire_drain_lost ewh_pipe_retire_drain_fault ewh_pipe_retire_stuck \
	  ewh_pipe_retire_stuck_remote ewh_pipe_retire_stuck_fault ewh_pipe_copy_local \
	  ewh_pipe_copy_remote ewh_pipe_copy_fault,\
	  $(BUILD)/$(model) $(BUILD)/$(model).m $(BUILD)/$(model).c $(BUILD)/$(model).log)
