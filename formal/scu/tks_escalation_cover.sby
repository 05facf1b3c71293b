[options]
mode cover
depth 40

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS tks_pkg.sv tks_escalation.sv tks_escalation_formal.sv --top tks_escalation_formal
prep -top tks_escalation_formal

[files]
rtl/scu/tks_pkg.sv
rtl/scu/tks_escalation.sv
rtl/common/tks_assert.svh
formal/scu/tks_escalation_formal.sv
