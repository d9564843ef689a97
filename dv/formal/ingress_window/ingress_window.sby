[tasks]
depth4 prove four
depth5 prove five
depth6 prove six
bounded smt four
reach smt four

[options]
prove: mode prove
prove: depth 4
bounded: mode bmc
bounded: depth 12
reach: mode cover
reach: depth 12

[engines]
smtbmc yices

[script]
four: read_slang -D FORMAL -G QueueDepth=1 -G Window=3 --top rcc_ingress_window_formal rcc_pkg.sv rcc_ingress_window.sv rcc_ingress_window_formal.sv
five: read_slang -D FORMAL -G QueueDepth=2 -G Window=3 --top rcc_ingress_window_formal rcc_pkg.sv rcc_ingress_window.sv rcc_ingress_window_formal.sv
six: read_slang -D FORMAL -G QueueDepth=2 -G Window=4 --top rcc_ingress_window_formal rcc_pkg.sv rcc_ingress_window.sv rcc_ingress_window_formal.sv
prep -top rcc_ingress_window_formal
memory_map
opt -fast

[files]
../../../rtl/rcc_pkg.sv
../../../rtl/rcc_ingress_window.sv
rcc_ingress_window_formal.sv
