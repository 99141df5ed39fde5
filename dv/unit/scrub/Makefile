ROOT      ?= $(abspath $(CURDIR)/../../..)
BUILD     ?= $(ROOT)/build/unit/scrub
VERILATOR ?= verilator
PKG       ?= $(ROOT)/rtl/ewh_pkg.sv
SEED      ?= 1
JOBS      ?= 2
TOP       := tb_scrub
SOURCES   := $(PKG) $(ROOT)/rtl/ewh_secded_enc.sv $(ROOT)/rtl/ewh_secded_dec.sv $(ROOT)/rtl/ewh_scrub.sv \
             $(CURDIR)/tb_scrub.sv
SUMMARY   := ^[0-9]+ passed, [0-9]+ failed$$

.PHONY: test build clean

# the summary is printed last; a crash or a failed assertion counts as one failure
test: build
	@$(BUILD)/obj/V$(TOP) +verilator+seed+$(SEED) +verilator+quiet > $(BUILD)/run.log 2>&1; \
	status=$$?; \
	grep -Ev '^- |$(SUMMARY)' $(BUILD)/run.log; \
	summary=$$(grep -E '$(SUMMARY)' $(BUILD)/run.log | tail -n 1); \
	if [ $$status -ne 0 ] || [ -z "$$summary" ]; then echo "0 passed, 1 failed"; exit 1; fi; \
	echo "$$summary"; \
	echo "$$summary" | grep -q ', 0 failed$$'

build:
	@mkdir -p $(BUILD)
	@$(VERILATOR) --binary --timing --assert $(OUTPUT_GROUPS:%=--output-groups %) -Wno-fatal -j $(JOBS) --top-module $(TOP) \
	  -Mdir $(BUILD)/obj -o V$(TOP) $(SOURCES) > $(BUILD)/build.log 2>&1 || \
	  { cat $(BUILD)/build.log; echo "0 passed, 1 failed"; exit 1; }

clean:
	rm -rf $(BUILD)
