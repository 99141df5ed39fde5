BENCHES := tb_tag_scrub

SOURCES_tb_tag_scrub = $(RTL)/ewh_pkg.sv $(RTL)/ewh_tag_scrub.sv $(UNIT)/tb_tag_scrub.sv

include ../unit.mk
