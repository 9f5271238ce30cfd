[tasks]
d1_pdr    d1 pdr
d2_pdr    d2 pdr
d3_pdr    d3 pdr
d4_pdr    d4 pdr
d8_pdr    d8 pdr
d1_kind   d1 kind
d2_kind   d2 kind
d3_kind   d3 kind
d4_kind   d4 kind
d8_kind   d8 kind
d16_kind  d16 kind
d32_kind  d32 kind
d1_cover  d1 cover
d2_cover  d2 cover
d3_cover  d3 cover
d4_cover  d4 cover
d8_cover  d8 cover

[options]
pdr:   mode prove
kind:  mode prove
kind:  depth 8
cover: mode cover
cover: depth 24

[engines]
pdr:   abc pdr
kind:  smtbmc yices
cover: smtbmc yices

[script]
d1: read_slang -G DEPTH=1 -f fv.f
d2: read_slang -G DEPTH=2 -f fv.f
d3: read_slang -G DEPTH=3 -f fv.f
d4: read_slang -G DEPTH=4 -f fv.f
d8: read_slang -G DEPTH=8 -f fv.f
d16: read_slang -G DEPTH=16 -f fv.f
d32: read_slang -G DEPTH=32 -f fv.f
prep -top ut_fifo_fv

[file fv.f]
kind: -D UT_FV_INDUCTION
--top ut_fifo_fv
ut_fifo.sv
ut_fifo_fv.sv

[files]
rtl/common/ut_fifo.sv
dv/formal/ut_fifo/ut_fifo_fv.sv
