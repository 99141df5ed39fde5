REPO ?= $(abspath ../../..)
BUILD ?= $(REPO)/build/unit/tag_array
BUILD_DIR ?= $(BUILD)
PKG ?= $(REPO)/rtl/ewh_pkg.sv
SEED ?= 1
JOBS ?= 2
VERILATOR ?= verilator

SOURCES := $(PKG) \
	$(REPO)/rtl/ewh_regfile_1r1w.sv \
	$(REPO)/rtl/ewh_plru.sv \
	$(REPO)/rtl/ewh_secded_enc.sv \
	$(REPO)/rtl/ewh_secded_dec.sv \
	$(REPO)/rtl/ewh_tag_array.sv \
	$(CURDIR)/tb_tag_array.sv

BINARY := $(BUILD_DIR)/Vtb_tag_array

.PHONY: all build test print-build-dir clean

all: build

build: $(BINARY)

$(BINARY): $(SOURCES)
	$(VERILATOR) --binary --timing --assert $(OUTPUT_GROUPS:%=--output-groups %) --top-module tb_tag_array \
		--x-assign unique --x-initial unique --build-jobs $(JOBS) \
		-Mdir $(BUILD_DIR) -o Vtb_tag_array $(SOURCES)

test:
	@$(CURDIR)/run.sh BUILD_DIR=$(BUILD_DIR) SEED=$(SEED)

print-build-dir:
	@echo $(BUILD_DIR)

clean:
	rm -rf $(BUILD_DIR)
