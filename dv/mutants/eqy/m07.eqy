# e0_first reset value: e0_first is rewritten in every clock, and its copies e1_first and
# e2_first are read only under e2_vld, so the first and valid flags are left unmatched and
# the accumulator partitions are proved by induction
[gold]
read_slang @GOLD@/rtl/pkg/fgr_pkg.sv @GOLD@/rtl/lib/sram/*.sv @GOLD@/rtl/lib/fgr_ram_2p.sv @GOLD@/rtl/lib/fgr_div.sv @GOLD@/rtl/eq/fgr_eq_inv.sv @GOLD@/rtl/eq/fgr_eq_comb.sv @GOLD@/rtl/eq/fgr_eq_solve.sv --top fgr_eq_solve -D SYNTHESIS
prep -flatten -top fgr_eq_solve
memory_map

[gate]
read_slang @GATE@/rtl/pkg/fgr_pkg.sv @GATE@/rtl/lib/sram/*.sv @GATE@/rtl/lib/fgr_ram_2p.sv @GATE@/rtl/lib/fgr_div.sv @GATE@/rtl/eq/fgr_eq_inv.sv @GATE@/rtl/eq/fgr_eq_comb.sv @GATE@/rtl/eq/fgr_eq_solve.sv --top fgr_eq_solve -D SYNTHESIS
prep -flatten -top fgr_eq_solve
memory_map

[match fgr_eq_solve]
gold-nomatch e0_first
gold-nomatch e1_first
gold-nomatch e2_first
gold-nomatch e0_vld
gold-nomatch e1_vld
gold-nomatch e2_vld

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 4
engine smtbmc bitwuzla
