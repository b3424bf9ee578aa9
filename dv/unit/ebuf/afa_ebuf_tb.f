rtl/afa_pkg.sv
rtl/if/afa_rxcell_if.sv
rtl/if/afa_rdesc_if.sv
rtl/if/afa_rel_if.sv
rtl/if/afa_police_if.sv
rtl/if/afa_reg_if.sv
rtl/lib/afa_ram_1r1w.sv
rtl/check/afa_ram_1r1w_check.sv
rtl/lib/afa_ram_1rw.sv
rtl/lib/afa_secded_enc.sv
rtl/lib/afa_secded_dec.sv
rtl/afa_ebuf_pkg.sv
rtl/afa_ebuf_fifo.sv
rtl/afa_ebuf_free.sv
rtl/afa_ebuf_data.sv
rtl/afa_ebuf_ptr.sv
rtl/afa_ebuf_police.sv
rtl/afa_ebuf_release.sv
rtl/afa_ebuf_queue.sv
rtl/afa_ebuf_early_slot.sv
rtl/afa_ebuf_early.sv
rtl/afa_ebuf_read.sv
rtl/afa_ebuf_out.sv
rtl/afa_ebuf_regs.sv
rtl/afa_ebuf.sv
rtl/check/afa_ebuf_check.sv
rtl/check/afa_ebuf_release_check.sv
rtl/check/afa_ebuf_police_check.sv
rtl/check/afa_ebuf_out_check.sv
rtl/check/afa_free_list_check.sv
rtl/check/afa_ebuf_free_check.sv
rtl/check/afa_ebuf_queue_check.sv
dv/unit/ebuf/afa_ebuf_tb.sv
