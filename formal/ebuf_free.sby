[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL --top afa_ebuf_free -G DEPTH=4 afa_ram_1r1w.sv afa_ram_1r1w_check.sv afa_ebuf_free.sv afa_free_list_check.sv afa_ebuf_free_check.sv
prep -top afa_ebuf_free
memory_map
opt -fast

[files]
../rtl/lib/afa_ram_1r1w.sv
../rtl/check/afa_ram_1r1w_check.sv
../rtl/afa_ebuf_free.sv
../rtl/check/afa_free_list_check.sv
../rtl/check/afa_ebuf_free_check.sv
