BUILD ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)/build/syn
FLOW_HOME ?= /opt/orfs/flow
OPENROAD ?= openroad
TIME ?= /usr/bin/time

SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
CONFIG := $(SYN_DIR)/config.mk
TOP := ewh_l1d
# stand-alone units below the 40,000-cell limit of a layout
PNR_UNITS ?= ewh_store_buffer ewh_wb_buffer ewh_lsu ewh_signature ewh_snoop ewh_age_fair \
             ewh_drain ewh_fill ewh_fabric ewh_apb_regs ewh_tx_mgr

export TMPDIR := /tmp
SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c
$(shell mkdir -p $(BUILD))

ORFS = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CONFIG) WORK_HOME=$(BUILD)
RESULTS = $(BUILD)/results/asap7/$(1)/base
REPORTS = $(BUILD)/reports/asap7/$(1)/base

.PHONY: synth pnr

# synthesis of the full block, then timing of its netlist at the slow corner
synth:
	@mkdir -p $(BUILD) $(call REPORTS,$(TOP))
	$(TIME) -v -o $(call REPORTS,$(TOP))/synth_time.txt $(ORFS) DESIGN_NAME=$(TOP) synth
	@grep -E 'Elapsed|Maximum resident' $(call REPORTS,$(TOP))/synth_time.txt
	STA_LEFS="$$($(ORFS) DESIGN_NAME=$(TOP) print-TECH_LEF print-SC_LEF print-ADDITIONAL_LEFS | sed -n 's/^[A-Z_]*LEFS*: //p')" \
	STA_LIBS="$$($(ORFS) DESIGN_NAME=$(TOP) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" \
	STA_NETLIST=$(call RESULTS,$(TOP))/1_2_yosys.v \
	STA_TOP=$(TOP) \
	STA_SDC=$(SYN_DIR)/constraints.sdc \
	  $(OPENROAD) -no_init -no_splash -exit $(SYN_DIR)/synth_timing.tcl 2>&1 | \
	  grep -v -E 'STA-1212|^Warning' | tee $(BUILD)/$(TOP)_synth_wc.rpt
	@grep -E 'cells$$|Chip area' $(call REPORTS,$(TOP))/synth_stat.txt | head -2

# layout of each unit in turn, then timing of the routed unit at both corners
pnr:
	@mkdir -p $(BUILD)
	$(file >$(BUILD)/pnr_signoff.tcl,$(PNR_SIGNOFF_TCL))
	@set -e; for unit in $(PNR_UNITS); do \
	  echo "pnr: $$unit"; \
	  $(ORFS) DESIGN_NAME=$$unit finish; \
	  $(ORFS) DESIGN_NAME=$$unit RUN_SCRIPT=$(BUILD)/pnr_signoff.tcl RUN_LOG_NAME_STEM=7_signoff run; \
	done


define PNR_SIGNOFF_TCL
source $$::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $$::env(RESULTS_DIR)/6_final.spef

proc worst_slack {corner delay} {
  set path_ends [find_timing_paths -scenes $$corner -path_delay $$delay -sort_by_slack -group_path_count 1]
  if {[llength $$path_ends] == 0} {
    return "none"
  }
  return [format %.1f [get_property [lindex $$path_ends 0] slack]]
}

foreach corner $$::env(CORNERS) {
  puts "corner $$corner setup [worst_slack $$corner max] hold [worst_slack $$corner min]"
  report_checks -scenes $$corner -path_delay max -digits 1
  report_checks -scenes $$corner -path_delay min -digits 1
}

# routing results
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {![$$net isSpecial] && [$$net getITermCount] + [$$net getBTermCount] > 1 && [$$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "unrouted nets $$unrouted"

set drc_report [open $$::env(REPORTS_DIR)/5_route_drc.rpt]
puts "router drc violations [regexp -all {violation type} [read $$drc_report]]"
close $$drc_report
endef
