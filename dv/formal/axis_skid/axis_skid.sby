[tasks]
prove
bounded smt
reach smt

[options]
prove: mode prove
bounded: mode bmc
bounded: depth 12
reach: mode cover
reach: depth 12

[engines]
prove: abc pdr
smt: smtbmc yices

[script]
read_slang -D FORMAL --top rcc_axis_skid_formal rcc_axis_skid.sv rcc_axis_skid_formal.sv
prep -top rcc_axis_skid_formal

[files]
../../../rtl/rcc_axis_skid.sv
rcc_axis_skid_formal.sv
