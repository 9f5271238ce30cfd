[tasks]
pdr
kind
cover

[options]
pdr:   mode prove
kind:  mode prove
kind:  depth 8
cover: mode cover
cover: depth 12

[engines]
pdr:   abc pdr
kind:  smtbmc yices
cover: smtbmc yices

[script]
read_slang -G WIDTH=8 -f fv.f
prep -top ut_reg_slice_fv

[file fv.f]
kind: -D UT_FV_INDUCTION
--top ut_reg_slice_fv
ut_reg_slice.sv
ut_reg_slice_fv.sv

[files]
rtl/common/ut_reg_slice.sv
dv/formal/ut_reg_slice/ut_reg_slice_fv.sv
