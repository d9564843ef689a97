[tasks]
bounded
reach

[options]
bounded: mode bmc
bounded: depth 8
reach: mode cover
reach: depth 12

[engines]
bounded: smtbmc bitwuzla
reach: smtbmc yices

[script]
read_slang -D FORMAL -G Depth=3 --top rcc_ctx_wbuf_formal rcc_ctx_wbuf.sv rcc_ctx_wbuf_formal.sv
prep -top rcc_ctx_wbuf_formal
memory_map
opt -fast

[files]
../../../rtl/rcc_ctx_wbuf.sv
rcc_ctx_wbuf_formal.sv
