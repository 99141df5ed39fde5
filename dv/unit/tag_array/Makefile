BENCHES := tb_tag_array
FLAGS   := --x-assign unique --x-initial unique

SOURCES_tb_tag_array = $(RTL)/ewh_pkg.sv \
                       $(RTL)/ewh_regfile_1r1w.sv \
                       $(RTL)/ewh_plru.sv \
                       $(RTL)/ewh_secded_enc.sv \
                       $(RTL)/ewh_secded_dec.sv \
                       $(RTL)/ewh_tag_array.sv \
                       $(UNIT)/tb_tag_array.sv
ARGS_tb_tag_array := +verilator+rand+reset+2

include ../unit.mk
