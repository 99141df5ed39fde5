BENCHES := tb_scrub_queue

SOURCES_tb_scrub_queue = $(RTL)/ewh_pkg.sv $(RTL)/ewh_scrub_queue.sv $(UNIT)/tb_scrub_queue.sv

include ../unit.mk
