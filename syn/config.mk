export PLATFORM = asap7

EWH_ROOT ?= $(abspath $(dir $(DESIGN_CONFIG))/..)

# top or unit
export DESIGN_NAME ?= ewh_l1d
export DESIGN_NICKNAME = $(DESIGN_NAME)

export VERILOG_FILES = $(addprefix $(EWH_ROOT)/,$(filter %.sv,$(shell cat $(EWH_ROOT)/rtl/ewh_l1d.f)))
export SDC_FILE = $(EWH_ROOT)/syn/constraints.sdc

# front end
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export VERILOG_DEFINES = -DEWH_ASAP7_MACROS -DSYNTHESIS
ifeq ($(REDUCED),1)
  export VERILOG_DEFINES += -DEWH_REDUCED
endif

# The flat ABC mapping of the whole block did not finish, so units are mapped one at a time.
export SYNTH_HIERARCHICAL ?= 1
export ADDER_MAP_FILE :=

# macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram_256x128.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_256x32.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram_256x128.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan
# ewh_fabric has 2,500 ports, more than the 2,428 pin positions on the edge of a die at 40 %
ifeq ($(DESIGN_NAME),ewh_fabric)
  export CORE_UTILIZATION ?= 30
endif
# ewh_snoop has 4,656 ports, more than the 3,948 pin positions on the edge of a die at 40 %
ifeq ($(DESIGN_NAME),ewh_snoop)
  export CORE_UTILIZATION ?= 28
endif
# ewh_scrub has 3,259 ports, more than the 1,988 pin positions on the edge of a die at 40 %
ifeq ($(DESIGN_NAME),ewh_scrub)
  export CORE_UTILIZATION ?= 12
endif
# ewh_retire has 4,111 ports, more than the 2,308 pin positions on the edge of a die at 40 %
ifeq ($(DESIGN_NAME),ewh_retire)
  export CORE_UTILIZATION ?= 10
endif
# ewh_drain has 6,005 ports, more than the 3,220 pin positions on the edge of a die at 40 %,
# so pins go one track apart on a die at 30 %
ifeq ($(DESIGN_NAME),ewh_drain)
  export CORE_UTILIZATION ?= 30
  export PLACE_PINS_ARGS ?= -min_distance 1 -min_distance_in_tracks
  export PRE_IO_PLACEMENT_TCL ?= $(EWH_ROOT)/syn/clock_pin.tcl
endif
# ewh_fill has 6,459 ports, more than the 3,024 pin positions on the edge of a die at 40 %,
# so pins go one track apart on a die at 25 %
ifeq ($(DESIGN_NAME),ewh_fill)
  export CORE_UTILIZATION ?= 25
  export PLACE_PINS_ARGS ?= -min_distance 1 -min_distance_in_tracks
  export PRE_IO_PLACEMENT_TCL ?= $(EWH_ROOT)/syn/clock_pin.tcl
endif
# ewh_lsu has 9,977 ports, more than the 3,840 pin positions on the edge of a die at 40 %,
# so pins go one track apart on a die at 18 %
ifeq ($(DESIGN_NAME),ewh_lsu)
  export CORE_UTILIZATION ?= 18
  export PLACE_PINS_ARGS ?= -min_distance 1 -min_distance_in_tracks
endif
# the store buffer's forwarding compares left about 10,000 router violations at 40 %
ifeq ($(DESIGN_NAME),ewh_store_buffer)
  export CORE_UTILIZATION ?= 28
  export PLACE_DENSITY ?= 0.45
endif
# at 40 % the detailed placer of clock tree synthesis found no site for a dummy clock load of the
# reduced ewh_tag_array (DPL-0036)
ifeq ($(DESIGN_NAME),ewh_tag_array)
  export CORE_UTILIZATION ?= 30
endif
# ewh_rst_sync is two flops, too small for a die from utilization, so a 10 um core leaves room for the rings and straps of the power grid
ifeq ($(DESIGN_NAME),ewh_rst_sync)
  export DIE_AREA ?= 0 0 14 14
  export CORE_AREA ?= 2 2 12 12
  export CORE_UTILIZATION :=
endif
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.55
