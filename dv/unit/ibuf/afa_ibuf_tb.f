rtl/afa_pkg.sv
rtl/if/afa_enq_if.sv
rtl/if/afa_adm_if.sv
rtl/if/afa_qevt_if.sv
rtl/if/afa_head_if.sv
rtl/if/afa_deq_if.sv
rtl/if/afa_icell_if.sv
rtl/if/afa_reg_if.sv
rtl/lib/afa_ram_1r1w.sv
rtl/check/afa_ram_1r1w_check.sv
rtl/lib/afa_ram_1rw.sv
rtl/lib/afa_secded_enc.sv
rtl/lib/afa_secded_dec.sv
rtl/afa_ibuf_pkg.sv
rtl/afa_ibuf_free.sv
rtl/afa_ibuf_data.sv
rtl/afa_ibuf_ptr.sv
rtl/afa_ibuf_enq.sv
rtl/afa_ibuf_deq.sv
rtl/afa_ibuf_flush.sv
rtl/afa_ibuf.sv
rtl/check/afa_ibuf_check.sv
rtl/check/afa_free_list_check.sv
rtl/check/afa_ibuf_free_check.sv
dv/unit/ibuf/afa_ibuf_tb.sv
