rtl/afa_pkg.sv
rtl/if/afa_reg_if.sv
rtl/lib/afa_sync.sv
rtl/afa_csr_apb.sv
rtl/afa_csr_core.sv
rtl/afa_csr.sv
rtl/check/afa_csr_check.sv
dv/unit/csr/afa_csr_tb.sv
