`ifndef FGR_BE_SCHED_SVH
`define FGR_BE_SCHED_SVH

class fgr_be_sched;

  fgr_pkg::fgr_sched_t entry[$];
  int                  n;

  function new(fgr_pkg::fgr_tmap_t tmap[512], int log2n);
    fgr_pkg::fgr_sched_t pilot_group[$];
    fgr_pkg::fgr_sched_t other_group[$];
    n = 1 << log2n;

    // ENTRIES IN ASCENDING K
    for (int k = 0; k <= n / 2; k++) begin
      fgr_pkg::fgr_sched_t item;
      item.k = k[fgr_pkg::TONE_W-1:0];
      if (k == 0) begin
        item.kind    = fgr_pkg::ENT_DC;
        item.kind_lo = tmap[0].kind;
        item.kind_hi = tmap[0].kind;
      end else if (k == n / 2) begin
        item.kind    = fgr_pkg::ENT_NYQ;
        item.kind_lo = tmap[k].kind;
        item.kind_hi = tmap[k].kind;
      end else begin
        item.kind    = fgr_pkg::ENT_PAIR;
        item.kind_lo = tmap[k].kind;
        item.kind_hi = tmap[n-k].kind;
      end
      if (item.kind_lo == fgr_pkg::TONE_NULL && item.kind_hi == fgr_pkg::TONE_NULL) continue;
      if (item.kind_lo == fgr_pkg::TONE_PILOT || item.kind_hi == fgr_pkg::TONE_PILOT)
        pilot_group.push_back(item);
      else other_group.push_back(item);
    end

    // PILOT ENTRIES FIRST
    entry = {pilot_group, other_group};
  endfunction

endclass

`endif
