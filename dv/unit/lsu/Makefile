# make -C dv/unit/lsu test [SEED=n]

REPO ?= $(abspath ../../..)
BUILD ?= $(REPO)/build/unit/lsu
SEED ?= 1
JOBS ?= 4
VERILATOR ?= verilator
PKG ?= $(REPO)/rtl/ewh_pkg.sv

SOURCES = $(PKG) \
          $(REPO)/rtl/ewh_macro_sched.sv \
          $(REPO)/rtl/ewh_secded_enc.sv \
          $(REPO)/rtl/ewh_secded_dec.sv \
          $(REPO)/rtl/ewh_load_check.sv \
          $(REPO)/rtl/ewh_load_pipe.sv \
          $(REPO)/rtl/ewh_lsu.sv \
          tb_lsu.sv

.PHONY: all build run test clean

all: run

test: run

build: $(BUILD)/tb_lsu

$(BUILD)/tb_lsu: $(SOURCES)
	mkdir -p $(BUILD)
	$(VERILATOR) --binary --timing --assert $(OUTPUT_GROUPS:%=--output-groups %) -Wno-fatal -Wno-lint -Wno-style \
	  -j $(JOBS) --top-module tb_lsu -Mdir $(BUILD)/obj -o $(BUILD)/tb_lsu $(SOURCES)

run: build
	@$(BUILD)/tb_lsu +verilator+seed+$(SEED) > $(BUILD)/tb_lsu.log 2>&1; \
	  status=$$?; \
	  grep -v -E '^[0-9]+ passed, [0-9]+ failed$$' $(BUILD)/tb_lsu.log; \
	  summary=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(BUILD)/tb_lsu.log | tail -n 1); \
	  if [ -z "$$summary" ]; then summary="0 passed, 1 failed"; status=1; fi; \
	  echo "$$summary"; \
	  case "$$summary" in *" 0 failed") exit $$status ;; *) exit 1 ;; esac

clean:
	rm -rf $(BUILD)/obj $(BUILD)/tb_lsu $(BUILD)/tb_lsu.log
