ROOT      := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD     ?= $(ROOT)/build/unit/mshr
VERILATOR ?= verilator
SEED      ?= 1

RTL := $(ROOT)/rtl/ewh_pkg.sv \
       $(ROOT)/rtl/ewh_rr_arb.sv \
       $(ROOT)/rtl/ewh_find_first.sv \
       $(ROOT)/rtl/ewh_fill.sv \
       $(ROOT)/rtl/ewh_mshr_alloc.sv \
       $(ROOT)/rtl/ewh_mshr_respond.sv \
       $(ROOT)/rtl/ewh_mshr.sv \
       $(ROOT)/rtl/ewh_wb_buffer.sv
TB  := $(ROOT)/dv/unit/mshr/tb_mshr_pkg.sv \
       $(ROOT)/dv/unit/mshr/tb_mshr.sv

.PHONY: test build clean

test: build
	@status=0; $(BUILD)/Vtb_mshr +seed=$(SEED) > $(BUILD)/run.log 2>&1 || status=$$?; \
	cat $(BUILD)/run.log; \
	summary=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(BUILD)/run.log | tail -n 1); \
	if [ -z "$$summary" ]; then \
	  echo "$$(grep -c ' pass ' $(BUILD)/run.log) passed, 1 failed"; exit 1; \
	fi; \
	echo "$$summary"; \
	if [ $$status -ne 0 ] || ! echo "$$summary" | grep -q ' 0 failed$$'; then exit 1; fi

build: $(BUILD)/Vtb_mshr

$(BUILD)/Vtb_mshr: $(RTL) $(TB)
	@mkdir -p $(BUILD)
	$(VERILATOR) --binary --timing --assert -j 4 -Wno-fatal \
	  --top-module tb_mshr -Mdir $(BUILD)/obj -o ../Vtb_mshr $(RTL) $(TB) > $(BUILD)/build.log 2>&1 \
	  || (cat $(BUILD)/build.log; exit 1)

clean:
	rm -rf $(BUILD)
