[tasks]
depth2 prove two
depth3 prove three
depth4 prove four
rows8 prove eight
bounded smt three
reach smt three

[options]
prove: mode prove
bounded: mode bmc
bounded: depth 12
reach: mode cover
reach: depth 12

[engines]
prove: abc pdr
smt: smtbmc bitwuzla

[script]
two: read_slang -D FORMAL -G Depth=2 --top rcc_fb_wbuf_formal rcc_ctx_wbuf.sv rcc_fb_wbuf_formal.sv
three: read_slang -D FORMAL -G Depth=3 --top rcc_fb_wbuf_formal rcc_ctx_wbuf.sv rcc_fb_wbuf_formal.sv
four: read_slang -D FORMAL -G Depth=4 --top rcc_fb_wbuf_formal rcc_ctx_wbuf.sv rcc_fb_wbuf_formal.sv
eight: read_slang -D FORMAL -G Depth=4 -G RowW=3 --top rcc_fb_wbuf_formal rcc_ctx_wbuf.sv rcc_fb_wbuf_formal.sv
prep -top rcc_fb_wbuf_formal
smt: memory_map
smt: opt -fast

[files]
../../../rtl/rcc_ctx_wbuf.sv
rcc_fb_wbuf_formal.sv
