# Shared rules of the unit testbenches. A unit Makefile names its builds in BENCHES and gives
# each build N its sources in SOURCES_N, then includes this file. Each build goes to BUILD/N.

SHELL      := /bin/bash
UNIT_MK    := $(lastword $(MAKEFILE_LIST))
UNIT       := $(CURDIR)
ROOT       ?= $(abspath $(UNIT)/../../..)
RTL        := $(ROOT)/rtl
BUILD      ?= $(ROOT)/build/unit/$(notdir $(UNIT))
VERILATOR  ?= verilator
JOBS       ?= 2
BUILD_JOBS ?= $(JOBS)

# defaults of each build, unless the unit Makefile sets TOP_N, FLAGS_N or SEED_ARG_N
FLAGS      ?= -Wno-fatal
top_of      = $(or $(TOP_$(1)),$(1))
flags_of    = $(if $(filter undefined,$(origin FLAGS_$(1))),$(FLAGS),$(FLAGS_$(1)))
seed_arg_of = $(if $(filter undefined,$(origin SEED_ARG_$(1))),+verilator+seed+$$seed,$(SEED_ARG_$(1)))

# seeds of each build, SEEDS_N where set; a seed given on the command line is the only one run
SEED  ?= 1
SEEDS ?= $(SEED)
ifeq ($(origin SEED),command line)
  seeds_of = $(SEED)
else
  seeds_of = $(or $(SEEDS_$(1)),$(SEEDS))
endif

SUMMARY := ^[0-9]+ passed, [0-9]+ failed$$

command_of = $(VERILATOR) --binary --timing --assert $(OUTPUT_GROUPS:%=--output-groups %) \
  $(call flags_of,$(1)) -j $(BUILD_JOBS) $(DEFINES_$(1)) --top-module $(call top_of,$(1)) \
  -Mdir $(BUILD)/$(1) -o V$(call top_of,$(1)) $(SOURCES_$(1))

.PHONY: test build clean force

# Every build runs once for each of its seeds, and the sum of their summaries is printed last.
# A crash, a failed assertion or a missing summary counts as one failure, and with
# EWH_STOP_ON_FAIL set the runs end at the first failure.
test: build
	@passed=0; failed=0; stop=0; \
	run() { \
	  binary=$$1; log=$$2; label=$$3; shift 3; \
	  "$$binary" "$$@" > "$$log" 2>&1; \
	  status=$$?; \
	  grep -Ev '^- |$(SUMMARY)' "$$log"; \
	  summary=$$(grep -E '$(SUMMARY)' "$$log" | tail -n 1); \
	  if [ $$status -ne 0 ] || [ -z "$$summary" ]; then summary="0 passed, 1 failed"; fi; \
	  echo "$$label: $$summary"; \
	  passed=$$((passed + $${summary%% passed*})); \
	  summary=$${summary##*, }; \
	  failed=$$((failed + $${summary%% failed})); \
	  [ $$failed -eq 0 ] || [ -z "$${EWH_STOP_ON_FAIL:-}" ]; \
	}; \
	$(foreach bench,$(BENCHES),[ $$stop -eq 1 ] || for seed in $(call seeds_of,$(bench)); do \
	  run $(BUILD)/$(bench)/V$(call top_of,$(bench)) $(BUILD)/$(bench)/run_$$seed.log \
	    "$(bench)$(if $(word 2,$(call seeds_of,$(bench))), seed $$seed)" \
	    $(call seed_arg_of,$(bench)) +verilator+quiet $(ARGS_$(bench)) || { stop=1; break; }; \
	done;) \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

build: $(foreach bench,$(BENCHES),$(BUILD)/$(bench)/V$(call top_of,$(bench)))

# A build is made again when a source, a Makefile or the Verilator command has changed.
define bench_rules
$(BUILD)/$(1)/command: force
	@mkdir -p $$(@D)
	@echo '$(call command_of,$(1))' | cmp -s - $$@ || echo '$(call command_of,$(1))' > $$@

$(BUILD)/$(1)/V$(call top_of,$(1)): $(SOURCES_$(1)) $(BUILD)/$(1)/command $(UNIT)/Makefile \
    $(UNIT_MK)
	@$(call command_of,$(1)) > $(BUILD)/$(1)/build.log 2>&1 || \
	  { cat $(BUILD)/$(1)/build.log; echo "0 passed, 1 failed"; exit 1; }
endef
$(foreach bench,$(BENCHES),$(eval $(call bench_rules,$(bench))))

clean:
	rm -rf $(BUILD)
