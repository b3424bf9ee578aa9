[options]
mode cover
depth 9

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D BOUND --top afa_isched_credit_formal afa_pkg.sv afa_ctl_if.sv afa_cevt_if.sv afa_ram_1r1w.sv afa_ram_1r1w_check.sv afa_isched_credit.sv afa_isched_credit_check.sv afa_isched_bound_check.sv afa_isched_credit_formal.sv fakeregfile_128x64.sv
prep -top afa_isched_credit_formal

[files]
../rtl/afa_pkg.sv
../rtl/if/afa_ctl_if.sv
../rtl/if/afa_cevt_if.sv
../rtl/lib/afa_ram_1r1w.sv
../rtl/check/afa_ram_1r1w_check.sv
../rtl/afa_isched_credit.sv
../rtl/check/afa_isched_credit_check.sv
../rtl/check/afa_isched_bound_check.sv
afa_isched_credit_formal.sv
fakeregfile_128x64.sv
