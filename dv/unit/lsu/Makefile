BENCHES := tb_lsu
FLAGS   := -Wno-fatal -Wno-lint -Wno-style

SOURCES_tb_lsu = $(RTL)/ewh_pkg.sv \
                 $(RTL)/ewh_macro_sched.sv \
                 $(RTL)/ewh_secded_enc.sv \
                 $(RTL)/ewh_secded_dec.sv \
                 $(RTL)/ewh_load_check.sv \
                 $(RTL)/ewh_load_pipe.sv \
                 $(RTL)/ewh_lsu.sv \
                 $(UNIT)/tb_lsu.sv

include ../unit.mk
