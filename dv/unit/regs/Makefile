SHELL     := /bin/bash
JOBS      ?= 2
ROOT      := $(abspath $(CURDIR)/../../..)
BUILD     ?= $(ROOT)/build/unit/regs
VERILATOR ?= verilator
RTL       := $(ROOT)/rtl
PKG       ?= $(RTL)/ewh_pkg.sv
SOURCES   := $(PKG) $(RTL)/ewh_age_fair.sv $(RTL)/ewh_apb_regs.sv $(CURDIR)/tb_regs.sv
BINARY    := $(BUILD)/Vtb_regs
SUMMARY   := ^[0-9]+ passed, [0-9]+ failed$$

.PHONY: test build clean

test: build
	@$(BINARY) +verilator+quiet > $(BUILD)/run.log 2>&1; status=$$?; \
	grep -Ev '$(SUMMARY)' $(BUILD)/run.log; \
	summary=$$(grep -E '$(SUMMARY)' $(BUILD)/run.log | tail -n 1); \
	if [ -z "$$summary" ]; then summary="0 passed, 1 failed"; fi; \
	echo "$$summary"; \
	[ $$status -eq 0 ] && [[ "$$summary" == *" 0 failed" ]]

build: $(BINARY)

$(BINARY): $(SOURCES)
	@mkdir -p $(BUILD)
	$(VERILATOR) --binary --timing --assert $(OUTPUT_GROUPS:%=--output-groups %) -j $(JOBS) -Wno-fatal --top-module tb_regs \
	  -Mdir $(BUILD)/obj -o $(BINARY) $(SOURCES) > $(BUILD)/build.log 2>&1 || \
	  { cat $(BUILD)/build.log; echo "0 passed, 1 failed"; exit 1; }

clean:
	rm -rf $(BUILD)
