ROOT      := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD     ?= $(ROOT)/build/unit/mshr
VERILATOR ?= verilator
SEED      ?= 1
BUILD_JOBS ?= 4

RTL := $(ROOT)/rtl/ewh_pkg.sv \
       $(ROOT)/rtl/ewh_rr_arb.sv \
       $(ROOT)/rtl/ewh_find_first.sv \
       $(ROOT)/rtl/ewh_secded_enc.sv \
       $(ROOT)/rtl/ewh_secded_dec.sv \
       $(ROOT)/rtl/ewh_line_check.sv \
       $(ROOT)/rtl/ewh_fill.sv \
       $(ROOT)/rtl/ewh_mshr_alloc.sv \
       $(ROOT)/rtl/ewh_mshr_respond.sv \
       $(ROOT)/rtl/ewh_mshr_request.sv \
       $(ROOT)/rtl/ewh_mshr_fill_buffer.sv \
       $(ROOT)/rtl/ewh_mshr_comp_ack.sv \
       $(ROOT)/rtl/ewh_mshr_entries.sv \
       $(ROOT)/rtl/ewh_mshr.sv \
       $(ROOT)/rtl/ewh_wb_buffer.sv
TB  := $(ROOT)/dv/unit/mshr/tb_mshr_pkg.sv \
       $(ROOT)/dv/unit/mshr/tb_mshr.sv
FLAG_RTL := $(ROOT)/rtl/ewh_fifo.sv \
            $(ROOT)/rtl/ewh_fabric.sv
FLAG_TB  := $(ROOT)/dv/unit/mshr/tb_mshr_tx_flag.sv

.PHONY: test build clean

# the random testbench, then the directed flag cases behind the fabric engine
test: build
	@status=0; $(BUILD)/Vtb_mshr +seed=$(SEED) > $(BUILD)/run.log 2>&1 || status=$$?; \
	$(BUILD)/Vtb_mshr_tx_flag >> $(BUILD)/run.log 2>&1 || status=$$?; \
	cat $(BUILD)/run.log; \
	passed=0; failed=0; count=0; \
	for summary in $$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(BUILD)/run.log | tr ' ,' '__'); do \
	  count=$$((count + 1)); \
	  passed=$$((passed + $$(echo $$summary | cut -d_ -f1))); \
	  failed=$$((failed + $$(echo $$summary | cut -d_ -f4))); \
	done; \
	if [ $$count -ne 2 ]; then failed=$$((failed + 2 - count)); fi; \
	echo "$$passed passed, $$failed failed"; \
	if [ $$status -ne 0 ] || [ $$failed -ne 0 ]; then exit 1; fi

build: $(BUILD)/Vtb_mshr $(BUILD)/Vtb_mshr_tx_flag

$(BUILD)/Vtb_mshr: $(RTL) $(TB)
	@mkdir -p $(BUILD)
	$(VERILATOR) --binary --timing --assert $(OUTPUT_GROUPS:%=--output-groups %) -j $(BUILD_JOBS) -Wno-fatal \
	  --top-module tb_mshr -Mdir $(BUILD)/obj -o ../Vtb_mshr $(RTL) $(TB) > $(BUILD)/build.log 2>&1 \
	  || (cat $(BUILD)/build.log; exit 1)

$(BUILD)/Vtb_mshr_tx_flag: $(RTL) $(FLAG_RTL) $(FLAG_TB)
	@mkdir -p $(BUILD)
	$(VERILATOR) --binary --timing --assert $(OUTPUT_GROUPS:%=--output-groups %) -j $(BUILD_JOBS) -Wno-fatal \
	  --top-module tb_mshr_tx_flag -Mdir $(BUILD)/obj_tx_flag -o ../Vtb_mshr_tx_flag \
	  $(RTL) $(FLAG_RTL) $(FLAG_TB) > $(BUILD)/build_tx_flag.log 2>&1 \
	  || (cat $(BUILD)/build_tx_flag.log; exit 1)

clean:
	rm -rf $(BUILD)
