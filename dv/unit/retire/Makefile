BENCHES := tb_retire

SOURCES_tb_retire = $(RTL)/ewh_pkg.sv $(RTL)/ewh_secded_enc.sv $(RTL)/ewh_secded_dec.sv \
                    $(RTL)/ewh_line_check.sv $(RTL)/ewh_retire.sv $(UNIT)/tb_retire.sv

include ../unit.mk
