BUILD       ?= $(CURDIR)/build
VERILATOR   ?= verilator
SLANG       ?= slang
YOSYS       ?= yosys
RTL_LIST    := rtl/ewh_l1d.f
TOP         := ewh_l1d
UNIT_TESTS  := $(sort $(dir $(wildcard dv/unit/*/Makefile)))

export TMPDIR ?= /tmp

.PHONY: all lint test elab coverage formal mutants model synth pnr unit dv clean

all: lint test elab

lint:
	@mkdir -p $(BUILD)/lint
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) rtl/ewh_lint.vlt -f $(RTL_LIST)
	$(SLANG) --top $(TOP) -f $(RTL_LIST) --error-limit=50 -Wextra
	@echo "lint: pass"

elab:
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys
	@echo "elab: pass"

test: unit dv

unit:
	@set -e; for dir in $(UNIT_TESTS); do \
	  echo "unit: $$dir"; \
	  $(MAKE) --no-print-directory -C $$dir BUILD=$(BUILD)/unit/$$(basename $$dir) test; \
	done

dv:
	$(MAKE) --no-print-directory -C dv BUILD=$(BUILD)/dv test

coverage:
	$(MAKE) --no-print-directory -C dv/coverage BUILD=$(BUILD)/coverage all

formal:
	$(MAKE) --no-print-directory -C formal BUILD=$(BUILD)/formal all

mutants:
	dv/mutants/run.sh -b $(BUILD)/mutants

model:
	$(MAKE) --no-print-directory -C model BUILD=$(BUILD)/model all

synth:
	$(MAKE) --no-print-directory -C syn BUILD=$(BUILD)/syn synth

pnr:
	$(MAKE) --no-print-directory -C syn BUILD=$(BUILD)/syn pnr

clean:
	rm -rf $(BUILD)
