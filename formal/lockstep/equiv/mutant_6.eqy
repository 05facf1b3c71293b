# =============================================================================
# mutant_6.eqy : rollback cycle count of the bound assertion
# =============================================================================

# The mutated count lies outside synthesis and feeds only the assertion
# a_rollback_bound, so both designs are read without the SYNTHESIS define and
# with assertions ignored. The count then has no load and every output of the
# step machine must come out identical.

[gold]
read_slang --no-synthesis-define --ignore-assertions -I gold/rtl/common --top tks_ls_recovery \
  gold/rtl/lockstep/tks_ls_pkg.sv \
  gold/rtl/lockstep/tks_ls_recovery.sv
prep -top tks_ls_recovery

[gate]
read_slang --no-synthesis-define --ignore-assertions -I gate/rtl/common --top tks_ls_recovery \
  gate/rtl/lockstep/tks_ls_pkg.sv \
  gate/rtl/lockstep/tks_ls_recovery.sv
prep -top tks_ls_recovery

[strategy sat]
use sat
depth 5
