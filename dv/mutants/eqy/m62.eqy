# lead count at 15 bits: the strict and the inclusive compare both give zero there. The row runs
# sync:small, so the unit is read with the small build's chain count, and its partitions are
# grouped into one, because a yosys run per register bit cost more than the proof itself
[gold]
read_slang @GOLD@/rtl/pkg/fgr_pkg.sv @GOLD@/rtl/sync/fgr_sync_lead.sv --top fgr_sync_lead -G NUM_CHAINS=1 -D SYNTHESIS
prep -top fgr_sync_lead

[gate]
read_slang @GATE@/rtl/pkg/fgr_pkg.sv @GATE@/rtl/sync/fgr_sync_lead.sv --top fgr_sync_lead -G NUM_CHAINS=1 -D SYNTHESIS
prep -top fgr_sync_lead

[collect fgr_sync_lead]
group *

[strategy sat]
use sat
depth 5
