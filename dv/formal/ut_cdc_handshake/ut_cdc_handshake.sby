[tasks]
pdr
kind
cover

[options]
multiclock on
pdr:   mode prove
kind:  mode prove
kind:  depth 12
cover: mode cover
cover: depth 40

[engines]
pdr:   abc pdr
kind:  smtbmc yices
cover: smtbmc yices

[script]
read_slang -f fv.f
prep -top ut_cdc_handshake_fv

[file fv.f]
kind: -D UT_FV_INDUCTION
--top ut_cdc_handshake_fv
ut_sync_bit.sv
ut_cdc_handshake.sv
ut_cdc_handshake_fv.sv

[files]
rtl/common/ut_sync_bit.sv
rtl/common/ut_cdc_handshake.sv
dv/formal/ut_cdc_handshake/ut_cdc_handshake_fv.sv
