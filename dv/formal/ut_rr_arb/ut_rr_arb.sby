[tasks]
n2_pdr    n2 pdr
n3_pdr    n3 pdr
n4_pdr    n4 pdr
n16_pdr   n16 pdr
n2_kind   n2 kind
n3_kind   n3 kind
n4_kind   n4 kind
n16_kind  n16 kind
n2_cover  n2 cover
n4_cover  n4 cover
n16_cover n16 cover

[options]
pdr:   mode prove
kind:  mode prove
kind:  depth 8
cover: mode cover
cover: depth 20

[engines]
pdr:   abc pdr
kind:  smtbmc yices
cover: smtbmc yices

[script]
n2:  read_slang -G N=2 -f fv.f
n3:  read_slang -G N=3 -f fv.f
n4:  read_slang -G N=4 -f fv.f
n16: read_slang -G N=16 -f fv.f
prep -top ut_rr_arb_fv

[file fv.f]
kind: -D UT_FV_INDUCTION
--top ut_rr_arb_fv
ut_rr_arb.sv
ut_rr_arb_fv.sv

[files]
rtl/common/ut_rr_arb.sv
dv/formal/ut_rr_arb/ut_rr_arb_fv.sv
