# run_bits on a tie: with slot_bits equal to max_r both arms give the same value, so the
# comparison's strictness is not observable
[gold]
read_slang @GOLD@/rtl/pkg/fgr_pkg.sv @GOLD@/rtl/eq/fgr_eq_comb.sv --top fgr_eq_comb -D SYNTHESIS
prep -top fgr_eq_comb

[gate]
read_slang @GATE@/rtl/pkg/fgr_pkg.sv @GATE@/rtl/eq/fgr_eq_comb.sv --top fgr_eq_comb -D SYNTHESIS
prep -top fgr_eq_comb

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 4
engine smtbmc bitwuzla
