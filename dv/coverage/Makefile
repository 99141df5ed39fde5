BUILD     ?= $(abspath $(CURDIR)/../..)/build/coverage
JOBS      ?= 8
ROOT      := $(abspath $(CURDIR)/../..)
DV        := $(ROOT)/dv
OBJ       := $(BUILD)/obj
SIM       := $(OBJ)/ewh_tb_top
DATA      := $(BUILD)/data
LOGS      := $(BUILD)/logs
TESTS     ?= $(DV)/tests/tests.list
KNOWN     ?= $(DV)/tests/known_failures.txt
PYTHON    ?= python3

# sources and flags come from the top-level testbench's own makefile, so both builds stay alike
dv_var = $(shell $(MAKE) -s --no-print-directory -C $(DV) --eval 'coverage-print-%: ; @echo $$($$*)' coverage-print-$(1))
VERILATOR := $(call dv_var,VERILATOR)
DV_FLAGS  := $(call dv_var,VFLAGS)
DEFINES   := $(call dv_var,DEFINES)
DUT_FILES := $(call dv_var,DUT_FILES)
TB_FILES  := $(call dv_var,TB_FILES)
COV_FLAGS := --coverage-line --coverage-user
COVERAGE  := $(VERILATOR)_coverage

export OBJCACHE ?= $(shell command -v ccache)

.PHONY: all build run report clean

all: report

build: $(SIM)

$(SIM): $(wildcard $(DV)/tb/* $(DV)/tests/*.sv $(DV)/tests/*.svh $(ROOT)/rtl/*.sv $(ROOT)/rtl/*.f)
	@test -n "$(DV_FLAGS)" || (echo "coverage: no flags read from $(DV)/Makefile"; exit 1)
	@mkdir -p $(OBJ)
	cd $(ROOT) && $(VERILATOR) $(DV_FLAGS) $(DEFINES) $(COV_FLAGS) --Mdir $(OBJ) -o ewh_tb_top $(DUT_FILES) $(TB_FILES) \
	  > $(OBJ)/build.log 2>&1 || (tail -40 $(OBJ)/build.log; exit 1)

# The tests run as make test runs them, each with a coverage file of its own. Their results are
# those of the plain model, so CI takes the suite's results from this run.
run: build
	@rm -rf $(DATA) $(LOGS)
	@mkdir -p $(DATA) $(LOGS)
	@COVERAGE_DATA=$(DATA) JOBS=$(JOBS) $(DV)/tests/run_tests.sh $(SIM) $(TESTS) $(KNOWN) $(LOGS)

report: run
	@$(PYTHON) $(CURDIR)/report.py --root $(ROOT) --data $(DATA) --out $(BUILD) \
	  --exclusions $(CURDIR)/exclusions.txt --tool $(COVERAGE) --target 90

clean:
	rm -rf $(BUILD)
