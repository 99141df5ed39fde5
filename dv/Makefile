BUILD     ?= $(abspath $(CURDIR)/..)/build/dv
VERILATOR ?= verilator
BUILD_JOBS ?= 8
JOBS      ?= $(shell nproc)
ROOT      := $(abspath $(CURDIR)/..)
REDUCED   ?= 0
OBJ       := $(BUILD)/rtl$(if $(filter 1,$(REDUCED)),_reduced)
DEFINES   := $(if $(filter 1,$(REDUCED)),-DEWH_REDUCED)
# error interrupt and array backdoor of the testbench
DEFINES   += -DEWH_ERR_IRQ -DEWH_BACKDOOR
SIM       := $(OBJ)/ewh_tb_top
TESTS     ?= $(CURDIR)/tests/tests.list
KNOWN     ?= $(CURDIR)/tests/known_failures.txt

# The C++ build is most of the build time, so a compiler cache is used when present.
# OUTPUT_GROUPS=0 keeps each class in C++ files of its own, so that after a change of one
# module the cache serves every other file. A build from nothing takes longer that way.
export OBJCACHE ?= $(shell command -v ccache)
OUTPUT_GROUPS ?=

DUT_FILES := -f $(ROOT)/rtl/ewh_l1d.f

TB_FILES := $(CURDIR)/tb/ewh_tb_if.sv $(CURDIR)/tb/ewh_tb_pkg.sv \
            $(CURDIR)/tests/ewh_tests_pkg.sv $(CURDIR)/tb/ewh_cover.sv $(CURDIR)/tb/ewh_tb_top.sv

VFLAGS := --binary --timing --assert -O2 --x-assign unique --x-initial unique \
          -Wno-fatal -Wno-lint -Wno-style -Wno-UNOPTFLAT -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC \
          --top-module ewh_tb_top -I$(CURDIR)/tb -I$(CURDIR)/tests \
          --build-jobs $(BUILD_JOBS) $(OUTPUT_GROUPS:%=--output-groups %) -CFLAGS -O1

.PHONY: build test clean

build: $(SIM)

$(SIM): $(wildcard $(CURDIR)/tb/* $(CURDIR)/tests/*.sv $(CURDIR)/tests/*.svh $(ROOT)/rtl/*.sv $(ROOT)/rtl/*.f)
	@mkdir -p $(OBJ)
	cd $(ROOT) && $(VERILATOR) $(VFLAGS) $(DEFINES) --Mdir $(OBJ) -o ewh_tb_top $(DUT_FILES) $(TB_FILES) \
	  > $(OBJ)/build.log 2>&1 || (tail -40 $(OBJ)/build.log; exit 1)

test: build
	@JOBS=$(JOBS) $(CURDIR)/tests/run_tests.sh $(SIM) $(TESTS) $(KNOWN) $(OBJ)/logs

clean:
	rm -rf $(OBJ)
