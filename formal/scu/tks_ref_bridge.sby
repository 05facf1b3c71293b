[options]
mode prove
multiclock on
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS tks_pkg.sv tks_sync2.sv tks_rst_sync.sv tks_ref_bridge.sv tks_ref_bridge_formal.sv --top tks_ref_bridge_formal
prep -top tks_ref_bridge_formal

[files]
rtl/scu/tks_pkg.sv
rtl/common/tks_sync2.sv
rtl/common/tks_rst_sync.sv
rtl/scu/tks_ref_bridge.sv
rtl/common/tks_assert.svh
formal/scu/tks_ref_bridge_formal.sv
