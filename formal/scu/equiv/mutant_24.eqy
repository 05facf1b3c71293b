# =============================================================================
# mutant_24.eqy : regfile strobe term feeding only an assertion
# =============================================================================

# With SYNTHESIS defined the assertion and its only input net are gone

[gold]
read_slang -D SYNTHESIS -I gold/rtl/common gold/rtl/scu/tks_pkg.sv gold/rtl/scu/tks_crc_scan.sv gold/rtl/scu/tks_regfile.sv --top tks_regfile
prep -top tks_regfile
memory_map

[gate]
read_slang -D SYNTHESIS -I gate/rtl/common gate/rtl/scu/tks_pkg.sv gate/rtl/scu/tks_crc_scan.sv gate/rtl/scu/tks_regfile.sv --top tks_regfile
prep -top tks_regfile
memory_map

[strategy sat]
use sat
depth 5
