BENCHES := tb_tag_scrub_array

SOURCES_tb_tag_scrub_array = $(RTL)/ewh_pkg.sv $(RTL)/ewh_regfile_1r1w.sv $(RTL)/ewh_plru.sv \
                             $(RTL)/ewh_secded_enc.sv $(RTL)/ewh_secded_dec.sv \
                             $(RTL)/ewh_tag_array.sv $(RTL)/ewh_scrub_queue.sv \
                             $(RTL)/ewh_tag_scrub.sv $(UNIT)/tb_tag_scrub_array.sv

include ../unit.mk
