BENCHES := tb_scrub

SOURCES_tb_scrub = $(RTL)/ewh_pkg.sv $(RTL)/ewh_secded_enc.sv $(RTL)/ewh_secded_dec.sv \
                   $(RTL)/ewh_scrub.sv $(UNIT)/tb_scrub.sv

include ../unit.mk
