BENCHES := tb_tx_mgr

SOURCES_tb_tx_mgr = $(RTL)/ewh_pkg.sv $(RTL)/ewh_tx_mgr.sv $(UNIT)/tb_tx_mgr.sv

include ../unit.mk
