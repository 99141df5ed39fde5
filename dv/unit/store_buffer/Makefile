BENCHES := tb_store_buffer tb_drain

# the drain testbench takes about 2 s a seed
SEEDS_tb_drain := 1 2 3 4 5 6 7 8

SOURCES_tb_store_buffer = $(RTL)/ewh_pkg.sv $(RTL)/ewh_store_buffer.sv $(UNIT)/tb_store_buffer.sv
SOURCES_tb_drain        = $(RTL)/ewh_pkg.sv $(RTL)/ewh_store_buffer.sv $(RTL)/ewh_find_first.sv \
                          $(RTL)/ewh_rr_arb.sv \
                          $(RTL)/ewh_device_write.sv \
                          $(RTL)/ewh_secded_enc.sv $(RTL)/ewh_secded_dec.sv \
                          $(RTL)/ewh_drain_check.sv \
                          $(RTL)/ewh_drain_pick.sv \
                          $(RTL)/ewh_drain_copy.sv \
                          $(RTL)/ewh_drain_keep.sv \
                          $(RTL)/ewh_drain_late.sv \
                          $(RTL)/ewh_drain.sv \
                          $(UNIT)/tb_drain.sv

include ../unit.mk
