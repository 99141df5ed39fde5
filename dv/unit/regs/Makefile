BENCHES := tb_regs

SOURCES_tb_regs = $(RTL)/ewh_pkg.sv $(RTL)/ewh_age_fair.sv $(RTL)/ewh_apb_regs.sv $(UNIT)/tb_regs.sv
SEED_ARG_tb_regs :=

include ../unit.mk
