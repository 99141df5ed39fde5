BUILD     ?= $(abspath $(CURDIR)/..)/build/formal
CYCLES    ?= 50000
VERILATOR ?= verilator
NAMES     ?=

export TMPDIR ?= /tmp
export VERILATOR

.PHONY: all clean

# every proof, then every property module under Verilator; a proof that is not decided fails
all:
	@./run.sh $(BUILD) $(CYCLES) $(NAMES)

clean:
	rm -rf $(BUILD)
