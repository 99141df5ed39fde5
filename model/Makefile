BUILD ?= ../build/model
RUMUR ?= rumur
CC ?= cc
CFLAGS ?= -O2 -mcx16
LIMIT ?= 300

RUMURFLAGS := --colour off --deadlock-detection stuck

.PHONY: all msg pipe clean
.SECONDARY:

all: msg pipe

msg: $(BUILD)/ewh_msg
	@$(call check,ewh_msg)

pipe: $(BUILD)/ewh_pipe
	@$(call check,ewh_pipe)

$(BUILD)/%.c: %.m
	@mkdir -p $(BUILD)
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

clean:
	rm -f $(BUILD)/ewh_msg $(BUILD)/ewh_msg.c $(BUILD)/ewh_msg.log
	rm -f $(BUILD)/ewh_pipe $(BUILD)/ewh_pipe.c $(BUILD)/ewh_pipe.log
