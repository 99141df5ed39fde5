REPO ?= $(abspath ../../..)
BUILD_DIR ?= $(REPO)/build/unit/tag_array
PKG ?= $(REPO)/rtl/ewh_pkg.sv
SEED ?= 1
VERILATOR ?= verilator

SOURCES := $(PKG) \
	$(REPO)/rtl/ewh_regfile_1r1w.sv \
	$(REPO)/rtl/ewh_plru.sv \
	$(REPO)/rtl/ewh_tag_array.sv \
	$(CURDIR)/tb_tag_array.sv

BINARY := $(BUILD_DIR)/Vtb_tag_array

.PHONY: all build print-build-dir clean

all: build

build: $(BINARY)

$(BINARY): $(SOURCES)
	$(VERILATOR) --binary --timing --assert --top-module tb_tag_array \
		--x-assign unique --x-initial unique --build-jobs 4 \
		-Mdir $(BUILD_DIR) -o Vtb_tag_array $(SOURCES)

print-build-dir:
	@echo $(BUILD_DIR)

clean:
	rm -rf $(BUILD_DIR)
