BUILD ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)/build/syn
FLOW_HOME ?= /opt/orfs/flow
OPENROAD ?= openroad
TIME ?= /usr/bin/time

SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
CONFIG := $(SYN_DIR)/config.mk
TOP := ewh_l1d
# Every unit of the top is laid out alone. ewh_tag_array and ewh_mshr are above the
# 40,000-cell limit of a layout at full size, so they are laid out from the reduced build.
PNR_UNITS ?= ewh_store_buffer ewh_wb_buffer ewh_lsu ewh_signature ewh_snoop ewh_age_fair \
             ewh_drain ewh_fill ewh_fabric ewh_apb_regs ewh_tx_mgr ewh_retire_table ewh_retry_pred \
             ewh_tag_scrub ewh_scrub ewh_retire ewh_scrub_queue ewh_data_array ewh_rst_sync
PNR_REDUCED_UNITS ?= ewh_tag_array ewh_mshr
REDUCED_BUILD ?= $(abspath $(BUILD)/../reduced/syn)

export TMPDIR := /tmp
SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c
$(shell mkdir -p $(BUILD))

ORFS_IN = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CONFIG) WORK_HOME=$(1)
ORFS = $(call ORFS_IN,$(BUILD))
RESULTS = $(BUILD)/results/asap7/$(1)/base
REPORTS = $(BUILD)/reports/asap7/$(1)/base

REPORT := python3 $(SYN_DIR)/report.py
WC_LIBS = $$($(ORFS) DESIGN_NAME=$(TOP) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')
CELLS_NETLIST ?= $(call RESULTS,$(TOP))/1_2_yosys.v
CELLS_REPORT ?= $(BUILD)/$(TOP)_cells_by_unit.txt
LAYOUT_BUILDS ?= $(BUILD) $(REDUCED_BUILD)

# gate-level checks of one netlist, outside CI
GATE_UNIT ?= ewh_store_buffer
# the block is synthesized only, a unit is laid out
GATE_NETLIST ?= $(if $(filter $(TOP),$(GATE_UNIT)),$(call RESULTS,$(TOP))/1_2_yosys.v,$(call RESULTS,$(GATE_UNIT))/6_final.v)
GATE_DIR = $(BUILD)/gate/$(GATE_UNIT)
GATE_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
             $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v \
             $(SYN_DIR)/fakeram_256x128.sv $(SYN_DIR)/fakeram7_256x32.sv \
             $(SYN_DIR)/fakeregfile_128x64.sv
IVERILOG ?= iverilog
VVP ?= vvp
VERILATOR ?= verilator
BUILD_JOBS ?= 2
ROOT := $(abspath $(SYN_DIR)/..)

# payload outputs that may be X while their valid is low (Interface, section Conventions);
# each is split into as many fields as its valid has bits
GATE_PAYLOADS_ewh_l1d := load_rsp_o=load_rsp_valid_o tx_rsp_o=tx_rsp_valid_o \
                         fab_req_o=fab_req_valid_o fab_rsp_out_o=fab_rsp_out_valid_o \
                         fab_dat_out_o=fab_dat_out_valid_o \
                         apb_prdata_o=apb_psel_i&&apb_penable_i&&!apb_pwrite_i
GATE_PAYLOADS = $(GATE_PAYLOADS_$(GATE_UNIT))

# The C++ of a netlist is compiled without optimization, because at -Os that of ewh_l1d
# does not build within hours.
GATE_VFLAGS = --binary --timing -Wno-fatal -Wno-lint -Wno-style --build-jobs $(BUILD_JOBS) \
              --output-groups 0 --output-split 20000 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

# the directed smoke program on one ewh_l1d, as netlist under Icarus or as RTL under Verilator;
# REDUCED=1 builds the RTL to match a reduced netlist
GATE_SMOKE_DIR = $(BUILD)/gate/smoke
GATE_SMOKE_TB := $(SYN_DIR)/gate_smoke_tb.sv
GATE_SMOKE_RTL = $(addprefix $(ROOT)/,$(filter %.sv,$(shell cat $(ROOT)/rtl/$(TOP).f)))

# unit testbenches that run on a netlist of their unit: top, then sources besides the package
GATE_TEST_ewh_apb_regs := tb_regs $(ROOT)/rtl/ewh_age_fair.sv $(ROOT)/dv/unit/regs/tb_regs.sv
GATE_TEST_ewh_store_buffer := tb_store_buffer $(ROOT)/dv/unit/store_buffer/tb_store_buffer.sv
GATE_TEST_ewh_tx_mgr := tb_tx_mgr $(ROOT)/dv/unit/tx_mgr/tb_tx_mgr.sv
GATE_TEST = $(GATE_TEST_$(GATE_UNIT))

.PHONY: synth cells pnr layouts gate gate-test gate-smoke gate-smoke-rtl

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
	@grep -E 'cells$$|Chip area' $(call REPORTS,$(TOP))/synth_stat.txt | sed -n 1,2p
	$(MAKE) --no-print-directory -f $(SYN_DIR)/Makefile BUILD=$(BUILD) cells

# cells and area of each unit of the top, from a synthesized netlist
cells:
	$(REPORT) cells --top $(TOP) $(CELLS_NETLIST) $(WC_LIBS) | tee $(CELLS_REPORT)

# layout of each unit in turn, then timing of the routed unit at both corners
pnr:
	@mkdir -p $(BUILD) $(REDUCED_BUILD)
	$(file >$(BUILD)/pnr_signoff.tcl,$(PNR_SIGNOFF_TCL))
	@failed=0; \
	for unit in $(PNR_UNITS); do \
	  echo "pnr: $$unit"; \
	  $(ORFS) REDUCED=0 DESIGN_NAME=$$unit finish && \
	  $(ORFS) REDUCED=0 DESIGN_NAME=$$unit RUN_SCRIPT=$(BUILD)/pnr_signoff.tcl RUN_LOG_NAME_STEM=7_signoff run || \
	  { echo "pnr: $$unit did not finish"; failed=1; }; \
	done; \
	for unit in $(PNR_REDUCED_UNITS); do \
	  echo "pnr: $$unit, reduced build"; \
	  $(call ORFS_IN,$(REDUCED_BUILD)) REDUCED=1 DESIGN_NAME=$$unit finish && \
	  $(call ORFS_IN,$(REDUCED_BUILD)) REDUCED=1 DESIGN_NAME=$$unit \
	    RUN_SCRIPT=$(BUILD)/pnr_signoff.tcl RUN_LOG_NAME_STEM=7_signoff run || \
	  { echo "pnr: $$unit did not finish"; failed=1; }; \
	done; \
	$(MAKE) --no-print-directory -f $(SYN_DIR)/Makefile BUILD=$(BUILD) REDUCED_BUILD=$(REDUCED_BUILD) \
	  layouts && [ $$failed -eq 0 ]

# cells, area, slack, unrouted nets and drc violations of every layout in LAYOUT_BUILDS, and
# a check that every unit of the top has a finished layout there that meets every target
layouts:
	$(REPORT) layouts --strict --top $(TOP) --filelist $(ROOT)/rtl/$(TOP).f \
	  $(LAYOUT_BUILDS) | tee $(BUILD)/layouts.txt

# a netlist simulated from X with the platform's cell models and the macro models
gate:
	@mkdir -p $(GATE_DIR)
	$(file >$(BUILD)/gate_ports.awk,$(GATE_PORTS_AWK))
	awk -v top=$(GATE_UNIT) -v dir=$(GATE_DIR) -v payloads='$(GATE_PAYLOADS)' \
	  -f $(BUILD)/gate_ports.awk $(GATE_NETLIST)
	$(IVERILOG) -g2012 -s gate_reset_tb -o $(GATE_DIR)/reset.vvp -I $(GATE_DIR) \
	  $(SYN_DIR)/gate_reset_tb.sv $(GATE_NETLIST) $(GATE_CELLS)
	$(VVP) -n $(GATE_DIR)/reset.vvp | tee $(GATE_DIR)/reset.log
	@grep -q 'every output known after reset' $(GATE_DIR)/reset.log
	$(if $(GATE_TEST),$(MAKE) --no-print-directory -f $(SYN_DIR)/Makefile BUILD=$(BUILD) gate-test)

# the smoke program on the netlist of ewh_l1d, from X under Icarus
gate-smoke:
	@[ $(GATE_UNIT) = $(TOP) ] || { echo "gate-smoke: GATE_UNIT must be $(TOP)"; exit 1; }
	@mkdir -p $(GATE_SMOKE_DIR)
	$(TIME) -v -o $(GATE_SMOKE_DIR)/build_time.txt \
	  $(IVERILOG) -g2012 -s gate_smoke_tb -o $(GATE_SMOKE_DIR)/smoke.vvp \
	  $(GATE_SMOKE_TB) $(GATE_NETLIST) $(GATE_CELLS)
	$(TIME) -v -o $(GATE_SMOKE_DIR)/run_time.txt $(VVP) -n $(GATE_SMOKE_DIR)/smoke.vvp | tee $(GATE_SMOKE_DIR)/smoke.log
	@grep -hE 'Elapsed|Maximum resident' $(GATE_SMOKE_DIR)/build_time.txt $(GATE_SMOKE_DIR)/run_time.txt
	@grep -q '^gate smoke: PASS' $(GATE_SMOKE_DIR)/smoke.log

# the same program on the RTL, two-state under Verilator
gate-smoke-rtl:
	@mkdir -p $(GATE_SMOKE_DIR)/rtl
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-UNOPTFLAT \
	  --build-jobs $(BUILD_JOBS) $(if $(filter 1,$(REDUCED)),-DEWH_REDUCED) \
	  --top-module gate_smoke_tb -Mdir $(GATE_SMOKE_DIR)/rtl -o smoke \
	  $(GATE_SMOKE_RTL) $(GATE_SMOKE_TB) \
	  > $(GATE_SMOKE_DIR)/rtl/build.log 2>&1 || { tail -40 $(GATE_SMOKE_DIR)/rtl/build.log; exit 1; }
	$(GATE_SMOKE_DIR)/rtl/smoke | tee $(GATE_SMOKE_DIR)/rtl/smoke.log
	@grep -q '^gate smoke: PASS' $(GATE_SMOKE_DIR)/rtl/smoke.log

# the unit's own testbench on its netlist, two-state under Verilator
gate-test:
	$(VERILATOR) $(GATE_VFLAGS) \
	  --top-module $(firstword $(GATE_TEST)) -Mdir $(BUILD)/gate/$(GATE_UNIT)/obj -o test \
	  $(ROOT)/rtl/ewh_pkg.sv $(wordlist 2,99,$(GATE_TEST)) $(GATE_NETLIST) $(GATE_CELLS) \
	  > $(BUILD)/gate/$(GATE_UNIT)/test_build.log 2>&1
	$(BUILD)/gate/$(GATE_UNIT)/obj/test +verilator+quiet 2>&1 | tee $(BUILD)/gate/$(GATE_UNIT)/test.log
	@grep -qE '^[0-9]+ passed, 0 failed$$' $(BUILD)/gate/$(GATE_UNIT)/test.log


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

# Inputs other than clock and reset are held at zero. A payload output is checked in
# fields, each only while its bit of the qualifier is not 0.
define GATE_PORTS_AWK
BEGIN {
  for (rule = 1; rule <= split(payloads, rules, " "); rule++) {
    split(rules[rule], pair, "=")
    qualifier[pair[1]] = pair[2]
  }
}
$$1 == "module" { name = $$2; sub(/\(.*/, "", name); inside = (name == top) }
inside && $$1 == "endmodule" { inside = 0 }
inside && ($$1 == "input" || $$1 == "output") && $$NF ~ /;$$/ {
  port = $$NF; sub(/;$$/, "", port)
  width = (NF == 3) ? $$2 " " : ""
  bits[port] = 1
  if (NF == 3) { split(substr($$2, 2, length($$2) - 2), range, ":"); bits[port] = range[1] - range[2] + 1 }
  if ($$1 == "output") {
    declarations = declarations "wire " width port ";\n"
    outputs[++count_outputs] = port
  } else if (port != "clk_i" && port != "rst_ni") {
    declarations = declarations "logic " width port " = '0;\n"
  }
  connections = connections (connections == "" ? "" : ",\n") "  ." port "(" port ")"
  count[$$1]++
}
END {
  if (count["input"] == 0 || count["output"] == 0) { print "no ports of " top > "/dev/stderr"; exit 1 }
  for (port in qualifier) {
    if (!(port in bits)) { print "payload " port " is no port of " top > "/dev/stderr"; exit 1 }
  }
  for (index_output = 1; index_output <= count_outputs; index_output++) {
    port = outputs[index_output]
    if (!(port in qualifier)) {
      checks = checks "if ($$isunknown(" port ")) begin errors++; $$display(\"unknown: " port " = %b\", " port "); end\n"
      continue
    }
    valid = qualifier[port]
    fields = (valid in bits) ? bits[valid] : 1
    if (bits[port] % fields != 0) { print port " does not split into " fields " fields" > "/dev/stderr"; exit 1 }
    field = bits[port] / fields
    qualifiers = qualifiers "wire [" fields - 1 ":0] valid_of_" port " = " valid ";\n"
    checks = checks "for (int i = 0; i < " fields "; i++) if (valid_of_" port "[i] !== 1'b0 && $$isunknown(" port "[i*" field " +: " field "])) begin errors++; $$display(\"unknown while valid: " port "[%0d] = %b\", i, " port "[i*" field " +: " field "]); end\n"
    count["payload"]++
  }
  printf "%s%s u_dut (\n%s\n);\n%s", declarations, top, connections, qualifiers > (dir "/gate_ports.svh")
  printf "%s", checks > (dir "/gate_checks.svh")
  printf "%s: %d inputs, %d outputs, %d of them payloads checked under their valid\n", top, count["input"], count["output"], count["payload"]
}
endef
