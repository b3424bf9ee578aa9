rtl/check/afa_link_check.sv
