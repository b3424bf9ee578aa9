[options]
mode bmc
depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top afa_ebuf_out_formal afa_pkg.sv afa_ebuf_pkg.sv afa_ram_1r1w.sv afa_ram_1r1w_check.sv afa_secded_dec.sv afa_ebuf_fifo.sv afa_ebuf_read.sv afa_ebuf_out.sv afa_ebuf_out_check.sv afa_ebuf_out_formal.sv fakeregfile_128x64.sv
prep -flatten -top afa_ebuf_out_formal
opt_dff -sat
opt -fast

[files]
../rtl/afa_pkg.sv
../rtl/afa_ebuf_pkg.sv
../rtl/lib/afa_ram_1r1w.sv
../rtl/check/afa_ram_1r1w_check.sv
../rtl/lib/afa_secded_dec.sv
../rtl/afa_ebuf_fifo.sv
../rtl/afa_ebuf_read.sv
../rtl/afa_ebuf_out.sv
../rtl/check/afa_ebuf_out_check.sv
afa_ebuf_out_formal.sv
fakeregfile_128x64.sv
