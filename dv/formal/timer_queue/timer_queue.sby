[tasks]
depth4 prove four
depth5 prove five
depth6 prove six
depth8 prove eight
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
four: read_slang -D FORMAL -G QueueDepth=4 --top rcc_timer_queue_formal rcc_pkg.sv rcc_ram_sp.sv rcc_timer_bank.sv rcc_timer_queue_formal.sv
five: read_slang -D FORMAL -G QueueDepth=5 --top rcc_timer_queue_formal rcc_pkg.sv rcc_ram_sp.sv rcc_timer_bank.sv rcc_timer_queue_formal.sv
six: read_slang -D FORMAL -G QueueDepth=6 --top rcc_timer_queue_formal rcc_pkg.sv rcc_ram_sp.sv rcc_timer_bank.sv rcc_timer_queue_formal.sv
eight: read_slang -D FORMAL -G QueueDepth=8 --top rcc_timer_queue_formal rcc_pkg.sv rcc_ram_sp.sv rcc_timer_bank.sv rcc_timer_queue_formal.sv
prep -top rcc_timer_queue_formal
memory_map
opt -fast

[files]
../../../rtl/rcc_pkg.sv
../../../rtl/rcc_ram_sp.sv
../../../rtl/rcc_timer_bank.sv
rcc_timer_queue_formal.sv
