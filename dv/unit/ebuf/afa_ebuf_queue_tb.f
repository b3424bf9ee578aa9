rtl/afa_pkg.sv
rtl/lib/afa_ram_1r1w.sv
rtl/check/afa_ram_1r1w_check.sv
rtl/afa_ebuf_pkg.sv
rtl/afa_ebuf_queue.sv
rtl/check/afa_ebuf_queue_check.sv
dv/unit/ebuf/afa_ebuf_queue_tb.sv
