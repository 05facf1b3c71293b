# =============================================================================
# mutant_19.eqy : width of the reference before its shift
# =============================================================================

[gold]
read_slang -I gold/rtl/common --top tks_foc_loop \
  gold/rtl/foc/tks_foc_pkg.sv \
  gold/rtl/foc/tks_foc_mul.sv \
  gold/rtl/foc/tks_foc_isqrt.sv \
  gold/rtl/foc/tks_foc_loop.sv
prep -top tks_foc_loop

[gate]
read_slang -I gate/rtl/common --top tks_foc_loop \
  gate/rtl/foc/tks_foc_pkg.sv \
  gate/rtl/foc/tks_foc_mul.sv \
  gate/rtl/foc/tks_foc_isqrt.sv \
  gate/rtl/foc/tks_foc_loop.sv
prep -top tks_foc_loop

[strategy sat]
use sat
depth 5
