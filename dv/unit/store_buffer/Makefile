ROOT      ?= $(abspath $(CURDIR)/../../..)
BUILD     ?= $(ROOT)/build/unit/store_buffer
VERILATOR ?= verilator
PKG       ?= $(ROOT)/rtl/ewh_pkg.sv
SEED      ?= 1
JOBS      ?= 2
TOPS      := tb_store_buffer tb_drain
SUMMARY   := ^[0-9]+ passed, [0-9]+ failed$$

SOURCES_tb_store_buffer := $(PKG) $(ROOT)/rtl/ewh_store_buffer.sv $(CURDIR)/tb_store_buffer.sv
SOURCES_tb_drain        := $(PKG) $(ROOT)/rtl/ewh_store_buffer.sv $(ROOT)/rtl/ewh_find_first.sv \
                           $(ROOT)/rtl/ewh_rr_arb.sv \
                           $(ROOT)/rtl/ewh_device_write.sv \
                           $(ROOT)/rtl/ewh_secded_enc.sv $(ROOT)/rtl/ewh_secded_dec.sv \
                           $(ROOT)/rtl/ewh_drain_check.sv \
                           $(ROOT)/rtl/ewh_drain_pick.sv \
                           $(ROOT)/rtl/ewh_drain_copy.sv \
                           $(ROOT)/rtl/ewh_drain_keep.sv \
                           $(ROOT)/rtl/ewh_drain_late.sv \
                           $(ROOT)/rtl/ewh_drain.sv \
                           $(CURDIR)/tb_drain.sv

.PHONY: test build clean

# each testbench prints its own summary; the total is printed last, and a crash or a
# failed assertion counts as one failure
test: build
	@pass=0; fail=0; \
	for top in $(TOPS); do \
	  $(BUILD)/$$top/V$$top +verilator+seed+$(SEED) +verilator+quiet > $(BUILD)/$$top.log 2>&1; \
	  status=$$?; \
	  grep -Ev '^- |$(SUMMARY)' $(BUILD)/$$top.log; \
	  summary=$$(grep -E '$(SUMMARY)' $(BUILD)/$$top.log | tail -n 1); \
	  if [ $$status -ne 0 ] || [ -z "$$summary" ]; then \
	    fail=$$((fail + 1)); \
	  else \
	    pass=$$((pass + $$(echo "$$summary" | cut -d' ' -f1))); \
	    fail=$$((fail + $$(echo "$$summary" | cut -d' ' -f3))); \
	  fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

build: $(addprefix build-,$(TOPS))

build-%:
	@mkdir -p $(BUILD)/$*
	@$(VERILATOR) --binary --timing --assert $(OUTPUT_GROUPS:%=--output-groups %) -Wno-fatal -j $(JOBS) --top-module $* \
	  -Mdir $(BUILD)/$* -o V$* $(SOURCES_$*) > $(BUILD)/$*/build.log 2>&1 || \
	  { cat $(BUILD)/$*/build.log; echo "0 passed, 1 failed"; exit 1; }

clean:
	rm -rf $(BUILD)
