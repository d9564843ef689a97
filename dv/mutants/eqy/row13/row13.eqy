# run.py fills in RTL_GOLD, RTL_GATE (the original and the mutated rtl/) and MACROS (the macro models)
[gold]
read_slang -D SYNTHESIS --blackboxed-module rcc_ram_sp --blackboxed-module rcc_path_probe --blackboxed-module rcc_lfsr --top rcc_path_sel MACROS RTL_GOLD/rcc_pkg.sv RTL_GOLD/rcc_ram_sp.sv RTL_GOLD/rcc_fifo.sv RTL_GOLD/rcc_axis_skid.sv RTL_GOLD/rcc_lfsr.sv RTL_GOLD/rcc_path_probe.sv RTL_GOLD/rcc_path_sel.sv
prep -top rcc_path_sel

[gate]
read_slang -D SYNTHESIS --blackboxed-module rcc_ram_sp --blackboxed-module rcc_path_probe --blackboxed-module rcc_lfsr --top rcc_path_sel MACROS RTL_GATE/rcc_pkg.sv RTL_GATE/rcc_ram_sp.sv RTL_GATE/rcc_fifo.sv RTL_GATE/rcc_axis_skid.sv RTL_GATE/rcc_lfsr.sv RTL_GATE/rcc_path_probe.sv RTL_GATE/rcc_path_sel.sv
prep -top rcc_path_sel

[strategy sat]
use sat
depth 2
