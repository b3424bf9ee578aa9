rtl/afa_pkg.sv
rtl/lib/afa_ram_1r1w.sv
rtl/check/afa_ram_1r1w_check.sv
rtl/afa_ebuf_fifo.sv
rtl/afa_isched_wrr.sv
rtl/afa_esched_pkg.sv
rtl/afa_esched_list.sv
rtl/check/afa_esched_list_check.sv
dv/unit/ebuf/afa_esched_list_tb.sv
