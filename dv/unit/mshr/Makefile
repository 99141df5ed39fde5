# the random testbench, then the directed flag cases behind the fabric engine
BENCHES := tb_mshr tb_mshr_tx_flag

MSHR_RTL = $(RTL)/ewh_pkg.sv \
           $(RTL)/ewh_rr_arb.sv \
           $(RTL)/ewh_find_first.sv \
           $(RTL)/ewh_secded_enc.sv \
           $(RTL)/ewh_secded_dec.sv \
           $(RTL)/ewh_line_check.sv \
           $(RTL)/ewh_fill.sv \
           $(RTL)/ewh_mshr_alloc.sv \
           $(RTL)/ewh_mshr_respond.sv \
           $(RTL)/ewh_mshr_request.sv \
           $(RTL)/ewh_mshr_fill_buffer.sv \
           $(RTL)/ewh_mshr_comp_ack.sv \
           $(RTL)/ewh_mshr_entries.sv \
           $(RTL)/ewh_mshr.sv \
           $(RTL)/ewh_wb_buffer.sv

SOURCES_tb_mshr         = $(MSHR_RTL) $(UNIT)/tb_mshr_pkg.sv $(UNIT)/tb_mshr.sv
SOURCES_tb_mshr_tx_flag = $(MSHR_RTL) $(RTL)/ewh_fifo.sv $(RTL)/ewh_fabric.sv \
                          $(UNIT)/tb_mshr_tx_flag.sv
SEED_ARG_tb_mshr         = +seed=$$seed
SEED_ARG_tb_mshr_tx_flag :=

include ../unit.mk
