[tasks]
pdr
cover

[options]
multiclock on
pdr:   mode prove
cover: mode cover
cover: depth 60

[engines]
pdr:   abc pdr
cover: smtbmc yices

[script]
read_slang -f fv.f
prep -top ut_cdc_handshake_fv

[file fv.f]
--top ut_cdc_handshake_fv
ut_sync_bit.sv
ut_reset_sync.sv
ut_cdc_handshake.sv
ut_cdc_handshake_fv.sv

[files]
rtl/common/ut_sync_bit.sv
rtl/common/ut_reset_sync.sv
rtl/common/ut_cdc_handshake.sv
dv/formal/ut_cdc_handshake/ut_cdc_handshake_fv.sv
