BENCHES := tb_retire_table

SOURCES_tb_retire_table = $(RTL)/ewh_pkg.sv $(RTL)/ewh_retire_table.sv $(UNIT)/tb_retire_table.sv

include ../unit.mk
