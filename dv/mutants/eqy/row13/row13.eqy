# run.py fills in RTL_GOLD, RTL_GATE (the original and the mutated rtl/) and MACROS (the macro models)
[gold]
read_slang -D SYNTHESIS --top rcc_path_update RTL_GOLD/rcc_pkg.sv RTL_GOLD/rcc_path_update.sv
prep -top rcc_path_update

[gate]
read_slang -D SYNTHESIS --top rcc_path_update RTL_GATE/rcc_pkg.sv RTL_GATE/rcc_path_update.sv
prep -top rcc_path_update

[strategy sat]
use sat
depth 2
