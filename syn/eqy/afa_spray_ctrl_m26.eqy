# Spray control lane against mutant m26

[options]
splitnets off

[gold]
read_slang ../../rtl/afa_pkg.sv ../../rtl/afa_spray_ctrl.sv --top afa_spray_ctrl -G SZ=afa_pkg::SIZE_SMALL
prep -top afa_spray_ctrl
opt_clean

# Run eqy from syn/eqy after the m26 row of dv/mutants/test_mutants.py, which writes the mutated copy
[gate]
read_slang ../../rtl/afa_pkg.sv ../../build/mutants/m26/rtl/afa_spray_ctrl.sv --top afa_spray_ctrl -G SZ=afa_pkg::SIZE_SMALL
prep -top afa_spray_ctrl
opt_clean

[strategy sat]
use sat
depth 2
