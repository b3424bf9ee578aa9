rtl/check/afa_link_check.sv
rtl/check/afa_ebuf_check.sv
