BUILD       ?= $(CURDIR)/build
VERILATOR   ?= verilator
SLANG       ?= slang
YOSYS       ?= yosys
RTL_LIST    := rtl/ewh_l1d.f
TOP         := ewh_l1d
UNIT_TESTS  := $(sort $(dir $(wildcard dv/unit/*/Makefile)))
REDUCED     ?= 0

# REDUCED=1 builds 32 sets and 8 MSHR entries for layout, in build folders of its own
ifeq ($(REDUCED),1)
  DEFINES   := -DEWH_REDUCED
  BUILD_SUB := /reduced
else
  DEFINES   :=
  BUILD_SUB :=
endif

export TMPDIR ?= /tmp

.PHONY: all lint test elab cfg coverage formal mutants model synth pnr unit dv fairness clean

all: lint test elab

lint:
	@mkdir -p $(BUILD)$(BUILD_SUB)/lint
	$(VERILATOR) --lint-only -Wall $(DEFINES) --top-module $(TOP) rtl/ewh_lint.vlt -f $(RTL_LIST)
	$(SLANG) $(DEFINES) --top $(TOP) -f $(RTL_LIST) --error-limit=50 -Wextra
	@echo "lint: pass"

elab:
	@mkdir -p $(BUILD)$(BUILD_SUB)/elab
	$(YOSYS) -q -l $(BUILD)$(BUILD_SUB)/elab/yosys.log \
	  -p "read_slang $(DEFINES) -f $(RTL_LIST) --top $(TOP); script syn/elab.ys"
	@echo "elab: pass"

# lint of every configuration field at a second legal value and at an illegal one
cfg:
	syn/cfg_sweep.sh $(BUILD)/cfg

test: unit dv

unit:
	@set -e; for dir in $(UNIT_TESTS); do \
	  echo "unit: $$dir"; \
	  $(MAKE) --no-print-directory -C $$dir BUILD=$(BUILD)/unit/$$(basename $$dir) test; \
	done

dv:
	$(MAKE) --no-print-directory -C dv BUILD=$(BUILD)/dv REDUCED=$(REDUCED) test

# five-seed fairness runs with the retry predictor on, and the contrast runs without it, outside CI.
# The every-counter runs with the predictor take far longer than the 1,200 s that one CI test is given.
fairness:
	TEST_SECONDS=10800 $(MAKE) --no-print-directory -C dv BUILD=$(BUILD)/dv REDUCED=$(REDUCED) TESTS=$(CURDIR)/dv/tests/fairness.list test

coverage:
	$(MAKE) --no-print-directory -C dv/coverage BUILD=$(BUILD)/coverage all

formal:
	$(MAKE) --no-print-directory -C formal BUILD=$(BUILD)/formal all

mutants:
	dv/mutants/run.sh -b $(BUILD)/mutants

model:
	$(MAKE) --no-print-directory -C model BUILD=$(BUILD)/model all

synth:
	$(MAKE) --no-print-directory -C syn BUILD=$(BUILD)$(BUILD_SUB)/syn REDUCED=$(REDUCED) synth

# every unit, ewh_tag_array and ewh_mshr from the reduced build, whatever REDUCED says
pnr:
	$(MAKE) --no-print-directory -C syn BUILD=$(BUILD)/syn REDUCED_BUILD=$(BUILD)/reduced/syn pnr

clean:
	rm -rf $(BUILD)
