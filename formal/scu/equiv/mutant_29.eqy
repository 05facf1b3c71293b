# =============================================================================
# mutant_29.eqy : configuration loop bound in the reference bank
# =============================================================================

# The mutant writes one element past the configuration array, which slang
# rejects by default. The write is ignored under the LRM rules (Verilator
# builds it), so the index warning is silenced on both sides.

[gold]
read_slang -Wno-index-oob -D SYNTHESIS -I gold/rtl/common gold/rtl/scu/tks_pkg.sv gold/rtl/scu/tks_crc_scan.sv gold/rtl/scu/tks_ref_regs.sv --top tks_ref_regs
prep -top tks_ref_regs
memory_map

[gate]
read_slang -Wno-index-oob -D SYNTHESIS -I gate/rtl/common gate/rtl/scu/tks_pkg.sv gate/rtl/scu/tks_crc_scan.sv gate/rtl/scu/tks_ref_regs.sv --top tks_ref_regs
prep -top tks_ref_regs
memory_map

[strategy sat]
use sat
depth 5
