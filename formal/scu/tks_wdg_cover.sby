[options]
mode cover
depth 40

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS tks_pkg.sv tks_wdg.sv tks_wdg_formal.sv --top tks_wdg_formal
prep -top tks_wdg_formal

[files]
rtl/scu/tks_pkg.sv
rtl/scu/tks_wdg.sv
rtl/common/tks_assert.svh
formal/scu/tks_wdg_formal.sv
