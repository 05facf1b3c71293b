[options]
mode cover
depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS tks_pkg.sv tks_chal_resp.sv tks_chal_resp_formal.sv --top tks_chal_resp_formal
prep -top tks_chal_resp_formal

[files]
rtl/scu/tks_pkg.sv
rtl/scu/tks_chal_resp.sv
rtl/common/tks_assert.svh
formal/scu/tks_chal_resp_formal.sv
