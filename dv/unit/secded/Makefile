ROOT      ?= $(abspath $(CURDIR)/../../..)
BUILD     ?= $(ROOT)/build/unit/secded
VERILATOR ?= verilator
PKG       ?= $(ROOT)/rtl/ewh_pkg.sv
SEED      ?= 1
JOBS      ?= 2
TOP       := tb_secded
SOURCES   := $(PKG) $(ROOT)/rtl/ewh_secded_enc.sv $(ROOT)/rtl/ewh_secded_dec.sv $(CURDIR)/tb_secded.sv
SUMMARY   := ^[0-9]+ passed, [0-9]+ failed$$
# the tag code is checked at the full and at the reduced tag width
VARIANTS  := full reduced

.PHONY: test build clean

# the summary is printed last; a crash or a failed assertion counts as one failure
test: build
	@failed=0; passed_all=0; failed_all=0; \
	for variant in $(VARIANTS); do \
	  $(BUILD)/$$variant/V$(TOP) +verilator+seed+$(SEED) +verilator+quiet > $(BUILD)/$$variant/run.log 2>&1; \
	  status=$$?; \
	  grep -Ev '^- |$(SUMMARY)' $(BUILD)/$$variant/run.log; \
	  summary=$$(grep -E '$(SUMMARY)' $(BUILD)/$$variant/run.log | tail -n 1); \
	  if [ $$status -ne 0 ] || [ -z "$$summary" ]; then summary="0 passed, 1 failed"; fi; \
	  echo "$$variant: $$summary"; \
	  passed_all=$$((passed_all + $$(echo "$$summary" | sed -E 's/ passed.*//'))); \
	  failed_all=$$((failed_all + $$(echo "$$summary" | sed -E 's/.* ([0-9]+) failed/\1/'))); \
	  echo "$$summary" | grep -q ', 0 failed$$' || failed=1; \
	done; \
	echo "$$passed_all passed, $$failed_all failed"; \
	exit $$failed

build:
	@for variant in $(VARIANTS); do \
	  mkdir -p $(BUILD)/$$variant; \
	  $(VERILATOR) --binary --timing --assert $(OUTPUT_GROUPS:%=--output-groups %) -Wno-fatal -j $(JOBS) --top-module $(TOP) \
	    $$( [ $$variant = reduced ] && echo -DEWH_REDUCED ) \
	    -Mdir $(BUILD)/$$variant -o V$(TOP) $(SOURCES) > $(BUILD)/$$variant/build.log 2>&1 || \
	    { cat $(BUILD)/$$variant/build.log; echo "0 passed, 1 failed"; exit 1; }; \
	done

clean:
	rm -rf $(BUILD)
