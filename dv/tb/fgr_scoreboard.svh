class fgr_record;
  int                    tag;
  fgr_pkg::fgr_status_e  status;
  fgr_pkg::fgr_cause_e   cause;
  longint unsigned       sidx;
  int                    delivered;
  int                    mod;
  int                    n_train;
  longint unsigned       llr_count;
  int                    cfo;            // NCO increment, signed
  logic [15:0]           evm;
  bit                    img_off;
  fgr_pkg::fgr_cplx_t    w[4];           // corrector coefficient per chain
  fgr_pkg::fgr_cplx_t    ratio[4];       // residual image ratio per chain
  logic [15:0]           noise[4];

  function new();
    tag     = 0;
    status  = fgr_pkg::ST_DONE;
    cause   = fgr_pkg::CAUSE_NONE;
    sidx    = 0;
    delivered = 0;
    mod     = 0;
    n_train = 0;
    llr_count = 0;
    cfo     = 0;
    evm     = '0;
    img_off = 0;
    for (int c = 0; c < 4; c++) begin
      w[c]     = '0;
      ratio[c] = '0;
      noise[c] = '0;
    end
  endfunction

  function void unpack(logic [63:0] beat[fgr_pkg::REC_BEATS]);
    tag       = int'(beat[0][15:0]);
    status    = fgr_pkg::fgr_status_e'(beat[0][18:16]);
    cause     = fgr_pkg::fgr_cause_e'(beat[0][23:20]);
    sidx      = 64'(beat[0][63:32]);
    delivered = int'(beat[1][11:0]);
    mod       = int'(beat[1][18:16]);
    n_train   = int'(beat[1][22:20]);
    llr_count = 64'(beat[1][63:32]);
    cfo       = int'(beat[2][31:0]);
    evm       = beat[2][47:32];
    img_off   = beat[2][48];
    for (int c = 0; c < 4; c++) begin
      w[c]     = beat[3+c][31:0];
      ratio[c] = beat[3+c][63:32];
      noise[c] = beat[7][16*c+:16];
    end
  endfunction

  function void pack(output logic [63:0] beat[fgr_pkg::REC_BEATS]);
    foreach (beat[i]) beat[i] = '0;
    beat[0][15:0]  = 16'(tag);
    beat[0][18:16] = status;
    beat[0][23:20] = cause;
    beat[0][63:32] = 32'(sidx);
    beat[1][11:0]  = 12'(delivered);
    beat[1][18:16] = 3'(mod);
    beat[1][22:20] = 3'(n_train);
    beat[1][63:32] = 32'(llr_count);
    beat[2][31:0]  = 32'(cfo);
    beat[2][47:32] = evm;
    beat[2][48]    = img_off;
    for (int c = 0; c < 4; c++) begin
      beat[3+c][31:0]  = w[c];
      beat[3+c][63:32] = ratio[c];
      beat[7][16*c+:16] = noise[c];
    end
  endfunction

  function string sprint();
    return $sformatf("tag %0d %s cause %s sidx %0d delivered %0d mod %0d n_train %0d llrs %0d",
                     tag, status.name(), cause.name(), sidx, delivered, mod, n_train, llr_count);
  endfunction
endclass

// What one descriptor must produce on the stream.
class fgr_expect;
  int                  tag;
  fgr_pkg::fgr_llr_t   llr[$];
  fgr_record           rec;
  bit                  exact     = 1;   // LLR values and measured record fields are predicted
  int                  num_chains;
  longint              wend[$];         // last sample of every delivered data window
  // An abort in mid-burst ends it at a symbol boundary that the model cannot place to the
  // clock: the beats must then be a whole number of symbols from the model's stream, and
  // the sample index may differ from the estimate by sidx_tol.
  bit                  delivered_free = 0;
  int                  tones_per_symbol = 1;
  int                  bits_per_tone = 1;
  int                  sidx_tol = 0;
  // The test judges the outcome and the LLRs itself: the beats need only fit the record.
  bit                  outcome_free = 0;

  function new(int tag_in);
    tag = tag_in;
    rec = new();
    rec.tag = tag_in;
  endfunction
endclass

// Compares every beat with the model and counts what is missing or extra.
class fgr_scoreboard;
  mailbox #(fgr_axis_beat) beats;
  fgr_expect           exp_q[$];
  fgr_record           got_q[$];        // every record received, in order
  int                  errors;
  int                  llr_seen;
  int                  records_seen;
  int                  max_print = 10;
  logic [63:0]         rec_beat[fgr_pkg::REC_BEATS];
  int                  rec_pos;
  int                  llr_pos;         // LLR beats of the current packet
  longint              llr_cycles[$];  // clocks of the current packet's LLR beats

  function new(mailbox #(fgr_axis_beat) beats_in);
    beats   = beats_in;
    errors  = 0;
    rec_pos = 0;
    llr_pos = 0;
  endfunction

  // LLR mismatches are printed up to max_print, record mismatches always.
  function void fail(string why, bit always_print = 0);
    errors++;
    if (errors <= max_print || always_print) $display("RESULT FAIL scoreboard: %s", why);
  endfunction

  function void add(fgr_expect e);
    exp_q.push_back(e);
  endfunction

  static function logic [63:0] llr_data(fgr_pkg::fgr_llr_t l);
    logic [63:0] d;
    d        = '0;
    d[47:0]  = l.llr;
    d[56:48] = l.tone;
    return d;
  endfunction

  task run();
    fgr_axis_beat beat;
    forever begin
      beats.get(beat);
      take(beat);
    end
  endtask

  function void take(fgr_axis_beat beat);
    fgr_expect e;
    if (exp_q.size() == 0) begin
      fail($sformatf("extra beat 0x%016h user %0b at clock %0d", beat.data, beat.user, beat.cycle));
      return;
    end
    e = exp_q[0];

    // LLR BEAT
    if (!beat.user) begin
      if (rec_pos != 0) fail("LLR beat inside a status record");
      if (beat.last) fail("TLAST on an LLR beat");
      if (!e.outcome_free) begin
        if (llr_pos >= e.llr.size()) begin
          fail($sformatf("tag %0d: extra LLR beat 0x%016h (expected %0d)", e.tag, beat.data,
                         e.llr.size()));
        end else if (e.exact && beat.data !== llr_data(e.llr[llr_pos])) begin
          fail($sformatf("tag %0d: LLR beat %0d is 0x%016h, expected 0x%016h", e.tag, llr_pos,
                         beat.data, llr_data(e.llr[llr_pos])));
        end else if (!e.exact && beat.data[56:48] !== e.llr[llr_pos].tone) begin
          fail($sformatf("tag %0d: LLR beat %0d carries tone %0d, expected %0d", e.tag, llr_pos,
                         beat.data[56:48], e.llr[llr_pos].tone));
        end
      end
      if (llr_pos == 0) llr_cycles.delete();
      llr_cycles.push_back(beat.cycle);
      llr_pos++;
      llr_seen++;
      return;
    end

    // RECORD BEAT
    rec_beat[rec_pos] = beat.data;
    if (beat.last != (rec_pos == fgr_pkg::REC_BEATS - 1))
      fail($sformatf("tag %0d: TLAST %0b on record beat %0d", e.tag, beat.last, rec_pos));
    rec_pos++;
    if (rec_pos < fgr_pkg::REC_BEATS && !beat.last) return;
    rec_pos = 0;
    check_record(e);
    void'(exp_q.pop_front());
    llr_pos = 0;
  endfunction

  function void check_record(fgr_expect e);
    fgr_record got;
    got = new();
    got.unpack(rec_beat);
    got_q.push_back(got);
    records_seen++;
    if (e.outcome_free) begin
      if (llr_pos != got.delivered * e.tones_per_symbol ||
          got.llr_count != longint'(llr_pos) * e.bits_per_tone || got.tag != e.rec.tag)
        fail($sformatf("tag %0d: %0d LLR beats, record {%s}", e.tag, llr_pos, got.sprint()), 1);
      return;
    end
    if (e.delivered_free) begin
      longint diff;
      diff = longint'(got.sidx) - longint'(e.rec.sidx);
      if (llr_pos % e.tones_per_symbol != 0 || got.delivered != llr_pos / e.tones_per_symbol ||
          got.llr_count != longint'(llr_pos) * e.bits_per_tone)
        fail($sformatf("tag %0d: %0d LLR beats, %0d symbols delivered, LLR count %0d", e.tag,
                       llr_pos, got.delivered, got.llr_count), 1);
      if (got.tag != e.rec.tag || got.status != e.rec.status || got.cause != e.rec.cause ||
          diff > longint'(e.sidx_tol) || diff < -longint'(e.sidx_tol) || got.mod != e.rec.mod ||
          got.n_train != e.rec.n_train)
        fail($sformatf("record is {%s}, expected {%s} with sample index within %0d", got.sprint(),
                       e.rec.sprint(), e.sidx_tol), 1);
      return;
    end
    if (llr_pos != e.llr.size())
      fail($sformatf("tag %0d: %0d LLR beats before the record, expected %0d", e.tag, llr_pos,
                     e.llr.size()), 1);
    if (got.tag != e.rec.tag || got.status != e.rec.status || got.cause != e.rec.cause ||
        got.sidx != e.rec.sidx || got.delivered != e.rec.delivered || got.mod != e.rec.mod ||
        got.n_train != e.rec.n_train || got.llr_count != e.rec.llr_count)
      fail($sformatf("record is {%s}, expected {%s}", got.sprint(), e.rec.sprint()), 1);
    if (!e.exact) return;
    if (got.cfo != e.rec.cfo || got.evm !== e.rec.evm || got.img_off != e.rec.img_off)
      fail($sformatf("tag %0d: cfo %0d evm %0d img_off %0b, expected %0d %0d %0b", e.tag, got.cfo,
                     got.evm, got.img_off, e.rec.cfo, e.rec.evm, e.rec.img_off), 1);
    for (int c = 0; c < 4; c++) begin
      if (got.w[c] !== e.rec.w[c] || got.ratio[c] !== e.rec.ratio[c] || got.noise[c] !== e.rec.noise[c])
        fail($sformatf("tag %0d chain %0d: w %08h ratio %08h noise %04h, expected %08h %08h %04h",
                       e.tag, c, got.w[c], got.ratio[c], got.noise[c], e.rec.w[c], e.rec.ratio[c],
                       e.rec.noise[c]), 1);
    end
  endfunction

  // End of test: nothing outstanding, nothing half received.
  function void final_check();
    if (rec_pos != 0) fail($sformatf("record cut after %0d beats", rec_pos), 1);
    foreach (exp_q[i])
      fail($sformatf("no record for tag %0d (%0d of %0d LLR beats seen)", exp_q[i].tag,
                     (i == 0) ? llr_pos : 0, exp_q[i].llr.size()), 1);
    if (errors > max_print) $display("RESULT FAIL scoreboard: %0d mismatches in all", errors);
  endfunction
endclass
