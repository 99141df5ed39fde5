BENCHES := tb_device_write

SOURCES_tb_device_write = $(RTL)/ewh_pkg.sv $(RTL)/ewh_device_write.sv $(UNIT)/tb_device_write.sv

include ../unit.mk
