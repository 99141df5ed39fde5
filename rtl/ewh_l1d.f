rtl/ewh_pkg.sv
rtl/ewh_rst_sync.sv
rtl/ewh_sram_1rw.sv
rtl/ewh_regfile_1r1w.sv
rtl/ewh_fifo.sv
rtl/ewh_rr_arb.sv
rtl/ewh_find_first.sv
rtl/ewh_h3_hash.sv
rtl/ewh_secded_enc.sv
rtl/ewh_secded_dec.sv
rtl/ewh_line_check.sv
rtl/ewh_plru.sv
rtl/ewh_tag_array.sv
rtl/ewh_data_array.sv
rtl/ewh_signature.sv
rtl/ewh_macro_sched.sv
rtl/ewh_load_check.sv
rtl/ewh_load_pipe.sv
rtl/ewh_lsu.sv
rtl/ewh_fill.sv
rtl/ewh_mshr_alloc.sv
rtl/ewh_mshr_respond.sv
rtl/ewh_mshr_request.sv
rtl/ewh_mshr_fill_buffer.sv
rtl/ewh_mshr_comp_ack.sv
rtl/ewh_mshr_entries.sv
rtl/ewh_mshr.sv
rtl/ewh_wb_buffer.sv
rtl/ewh_store_buffer.sv
rtl/ewh_device_write.sv
rtl/ewh_drain_check.sv
rtl/ewh_drain_pick.sv
rtl/ewh_drain_copy.sv
rtl/ewh_drain_keep.sv
rtl/ewh_drain_late.sv
rtl/ewh_drain.sv
rtl/ewh_tx_mgr.sv
rtl/ewh_age_fair.sv
rtl/ewh_retry_pred.sv
rtl/ewh_apb_regs.sv
rtl/ewh_snoop.sv
rtl/ewh_retire_table.sv
rtl/ewh_scrub_queue.sv
rtl/ewh_scrub.sv
rtl/ewh_tag_scrub.sv
rtl/ewh_retire.sv
rtl/ewh_fabric.sv
rtl/ewh_l1d.sv
