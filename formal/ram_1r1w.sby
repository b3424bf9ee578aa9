[tasks]
model
macro

[options]
mode bmc
depth 8

[engines]
smtbmc yices

[script]
model: read_slang -D FORMAL --top afa_ram_1r1w_formal -G DEPTH=8 -G WIDTH=4 afa_ram_1r1w.sv afa_ram_1r1w_check.sv afa_ram_1r1w_formal.sv
macro: read_slang -D FORMAL -D SYNTHESIS --top afa_ram_1r1w_formal -G DEPTH=256 -G WIDTH=8 afa_ram_1r1w.sv afa_ram_1r1w_check.sv afa_ram_1r1w_formal.sv fakeregfile_128x64.sv
prep -top afa_ram_1r1w_formal

[files]
../rtl/lib/afa_ram_1r1w.sv
../rtl/check/afa_ram_1r1w_check.sv
afa_ram_1r1w_formal.sv
fakeregfile_128x64.sv
