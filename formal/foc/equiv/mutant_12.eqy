# =============================================================================
# mutant_12.eqy : saturation bound of the rounded compare term
# =============================================================================

[gold]
read_slang -I gold/rtl/common --top tks_foc_modulator \
  gold/rtl/foc/tks_foc_pkg.sv \
  gold/rtl/foc/tks_foc_modulator.sv
prep -top tks_foc_modulator

[gate]
read_slang -I gate/rtl/common --top tks_foc_modulator \
  gate/rtl/foc/tks_foc_pkg.sv \
  gate/rtl/foc/tks_foc_modulator.sv
prep -top tks_foc_modulator

[strategy sat]
use sat
depth 5
