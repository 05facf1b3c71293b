# =============================================================================
# mutant_19.eqy : width of the reference before its shift
# =============================================================================

[gold]
read_slang -I gold/rtl/common --top tks_foc_pi \
  gold/rtl/foc/tks_foc_pkg.sv \
  gold/rtl/foc/tks_foc_isqrt.sv \
  gold/rtl/foc/tks_foc_pi.sv
prep -top tks_foc_pi

[gate]
read_slang -I gate/rtl/common --top tks_foc_pi \
  gate/rtl/foc/tks_foc_pkg.sv \
  gate/rtl/foc/tks_foc_isqrt.sv \
  gate/rtl/foc/tks_foc_pi.sv
prep -top tks_foc_pi

[strategy sat]
use sat
depth 5
