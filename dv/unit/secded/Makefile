# the tag code is checked at the full and at the reduced tag width
BENCHES := full reduced

TOP_full        := tb_secded
TOP_reduced     := tb_secded
SOURCES_full     = $(RTL)/ewh_pkg.sv $(RTL)/ewh_secded_enc.sv $(RTL)/ewh_secded_dec.sv \
                   $(UNIT)/tb_secded.sv
SOURCES_reduced  = $(SOURCES_full)
DEFINES_reduced := -DEWH_REDUCED

include ../unit.mk
