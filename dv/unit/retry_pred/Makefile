BENCHES := tb_retry_pred

SOURCES_tb_retry_pred = $(RTL)/ewh_pkg.sv $(RTL)/ewh_retry_pred.sv $(RTL)/ewh_tx_mgr.sv \
                        $(UNIT)/tb_retry_pred.sv

include ../unit.mk
