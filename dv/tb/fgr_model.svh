class fgr_model_burst;
  fgr_burst            desc;
  fgr_expect           exp;
  int                  slot;
  longint              nn;                // N and symbol length of the burst's bank
  longint              sym;
  longint              trig_start;        // estimated preamble start A
  longint              qual_n;
  longint              e_body;            // expected start of training body 0
  longint              l_early;           // last start of the early search window L1
  longint              l_late;            // last start of the late search window L2
  longint              l_end;             // L1 or L2, the end of the window that decides the search
  longint              l_taken = -1;      // last start L read by the deciding step, -1 before it
  longint              early_peak;        // early window kept for the late decision
  longint              early_sp;
  bit                  early_coherent;
  bit                  early_usable;      // passed step 2 and clear
  // guard after the timing report
  bit                  guarded;           // guard starts left to check
  longint              guard_peak;        // taken peak P
  longint              guard_from;        // first and last start of the guard set
  longint              guard_to;
  bit                  guard_late;        // trip level of the late guard
  bit                  withdrawn;
  longint              withdraw_clock = -1; // clock of the withdrawal, as tim_clock
  longint              u_tim;             // sample time the timing result is out
  longint              tim_clock;         // clock of the timing result, 4 per sample time
  int                  skip;              // leading prefix samples left out of the correlation
  longint              t_point;           // timing point T
  bit                  ended;             // outcome decided
  bit                  finished;          // record written
  bit                  tim_failed;
  int                  next_win;          // next window to emit
  longint              last_clock;        // clock in which the previous window was taken
  int                  delivered;
  longint              cut_at;            // windows ending at or after this are dropped
  bit                  cut_moved;         // cut moved back by a symbol that found no room
  int                  sat_count;
  longint              sat_report = -1;   // clock of the timing report until its beats are counted
  longint              win_clock[$];      // clocks in which the windows reach ctl
  longint              last_win_clock = -1;
  // prefix correlation and fine CFO
  int                  next_cpc;
  longint              sum_re;
  longint              sum_im;
  int                  resid;
  bit                  have_resid;
  int                  tph[8];
  longint              commit_at;
  longint              train0_wend = -1;  // training window 0, for the commit phase
  int                  cph;               // phase that r gathered up to the commit
  fgr_pkg::fgr_win_t   held_win[$];      // emitted windows waiting for their push
  fgr_model_be         be;               // one back-end model per burst, so that two can overlap
  int                  w_re[4];           // corrector w captured at the timing point
  int                  w_im[4];
  longint              theta;             // signal-loss threshold from the floors at qualification
  longint              loss_wend[$];      // data windows waiting for their loss decision
  longint              loss_at[$];        // sample time of each decision
  longint              loss_n = -1;       // sample time of the decision that ended the burst
  longint              posted_at = -1;    // sample time of a post made while samples flow
  int                  cfo_inc;           // fine estimate of the last training symbol
  longint              trim;              // dinc of every correction pilot sent for the burst
  int                  coarse;
  int                  freeze_index;      // its interval in the model's freeze list
  int                  hold_index = -1;   // its interval in the model's hold list
  // carrier loop and drift
  int                  slip_sym[$];       // data symbol of the first window each slip moved
  bit                  slip_late[$];
  int                  slip_n;            // net window offset of the slips taken
  int                  corr_taken;        // taken by cfo
  int                  corr_dropped;      // released but refused by cfo (owner or load)
  int                  slip_dropped;      // released but refused by sync
  int                  late_results;      // results late for their release
  int                  tail_state;        // summed last corrections: 0 none, 1 applied, 2 refused
  longint              tail_sample;       // sample time at which cfo took or refused them
endclass

class fgr_model;
  localparam longint  LOSS_LAG = 16;      // window end to the signal-loss decision, sample times
  localparam longint  LOOP_LAG = 8;       // window end to a loop correction at the NCO

  int                 num_chains;
  int                 fft_log2_max;
  fgr_model_fe        fe;
  fgr_model_det       det;
  fgr_pkg::fgr_cfg_t  pc;
  fgr_tb_cfg          cfg;
  fgr_pkg::fgr_tmap_t tmap[512];
  longint             nn;
  longint             sym;
  longint             admit_delay;        // window end to the symbol's admission, sample times
  longint             load_delay;

  // SAMPLE HISTORY
  longint             fe_re[4][];
  longint             fe_im[4][];
  longint             rot_re[4][];
  longint             rot_im[4][];
  longint             metric[];
  bit                 sat_at[4][];        // saturated beats of the enabled chains

  // NCO
  longint             phase;
  longint             inc;
  longint             inc_at[];           // increment that derotated each sample time
  int                 owner;
  bit                 loaded;
  longint             load_at;
  int                 load_slot;
  longint             coarse;
  longint             est_slot_inc[2];    // increment that est stores per slot at each coarse load
  longint             commit_target;
  longint             commit_resid;
  bit                 commit_pending;
  fgr_model_burst     commit_burst;
  longint             corr_target[$];     // pilot corrections taken and not yet applied
  int                 corr_dphase[$];
  int                 corr_dinc[$];
  longint             tail_at[$];         // summed corrections of bursts' last symbols, on their way
  int                 tail_dphase[$];
  int                 tail_dinc[$];
  fgr_model_burst     tail_burst[$];

  // SEQUENCER
  fgr_model_burst     queue[$];          // descriptors not yet timed, head first
  fgr_model_burst     flight[$];         // bursts with a timing point, oldest first
  fgr_model_burst     acq;               // accepted, waiting for timing
  fgr_model_burst     all[$];
  bit                 trig_taken;
  longint             arm_from = -1;      // first sample time armed again after a failed search
  longint             last_result_clock = -1; // clock of the latest o_tim_vld or o_tim_fail
  longint             trig_taken_start;
  longint             trig_taken_n;
  bit                 slot_busy[2];
  longint             slot0_clocks[$];    // clocks in which slot 0 took a window
  longint             slot_free_at[2];

  // IQ FREEZE, in beat clocks 4·sidx + chain, because fe samples it per beat at issue
  longint             freeze_on_q[$];
  longint             freeze_off_q[$];
  longint             freeze_lag;         // trigger event to the first frozen beat
  longint             fail_lag;           // timing failure to the first beat no longer frozen
  longint             gain_lag;           // SAMPLE_CNT at a gain step, minus the sample after it

  // DC HOLD, in the same beat clocks
  longint             hold_on_q[$];
  longint             hold_off_q[$];
  longint             window_lag;         // window clock to the first beat after the hold
  longint             end_lag;            // decision at the end of a sample time to the first free beat
  longint             gain_log[$];        // sample times after gain steps on enabled chains

  // FIRMWARE EVENTS, in sample times, -1 for none
  longint             abort_at = -1;
  longint             flush_at = -1;
  longint             post_at[int];       // descriptor index to the sample time of its post

  // LLR BUFFER
  longint             stream_from = 0;    // sample time from which TREADY stays high, 0 for always
  longint             llr_committed;      // reserved and stored entries

  bit                 trace;

  function new(int num_chains_in, int fft_log2_max_in);
    trace        = $test$plusargs("trace_events");
    num_chains   = num_chains_in;
    fft_log2_max = fft_log2_max_in;
    fe           = new(num_chains);
    det          = new(num_chains);
    load_delay   = (num_chains + 26 + 3) / 4;
    freeze_lag   = 20 + num_chains;
    fail_lag     = 32 + num_chains;
    window_lag   = 34 + num_chains;
    end_lag      = 13 + num_chains;
    gain_lag     = -4;
  endfunction

  static function longint wrap24(longint value);
    longint v;
    v = value & 64'hFFFFFF;
    return (v >= (1 << 23)) ? v - (1 << 24) : v;
  endfunction

  static function int bitlen(int value);
    int count;
    count = 0;
    while (value > 0) begin
      value = value >> 1;
      count++;
    end
    return count;
  endfunction

  // Makes a bank the active configuration. A descriptor whose burst holds another bank
  // than the active one was posted after a commit.
  function void activate(fgr_tb_cfg bank);
    int enabled;
    cfg = bank;
    pc  = cfg.packed_cfg();
    nn  = cfg.n();
    sym = nn + cfg.cp;
    enabled = 0;
    for (int c = 0; c < num_chains; c++) if (pc.chain_mask[c]) enabled++;
    admit_delay = (24 + enabled * nn + nn + 40 + 3) / 4;
    for (int k = 0; k < 512; k++) tmap[k] = cfg.tmap_entry(k);
  endfunction

  function bit needs_swap(fgr_model_burst head);
    return head.desc.cfg != cfg;
  endfunction

  // PREDICTION
  function void predict(fgr_tb_cfg cfg_in, fgr_burst desc[$], fgr_scene scene,
                        ref fgr_expect exp_q[$]);
    activate(cfg_in);
    for (int c = 0; c < 4; c++) begin
      fe_re[c]  = new[scene.length];
      fe_im[c]  = new[scene.length];
      rot_re[c] = new[scene.length];
      rot_im[c] = new[scene.length];
    end
    metric  = new[scene.length];
    for (int c = 0; c < 4; c++) sat_at[c] = new[scene.length];
    inc_at  = new[scene.length];
    phase   = 0;
    inc     = 0;
    owner   = 0;
    loaded  = 0;
    load_at = -1;
    commit_pending = 0;
    corr_target.delete();
    corr_dphase.delete();
    corr_dinc.delete();
    trig_taken = 0;
    acq = null;
    llr_committed = 0;
    for (int s = 0; s < 2; s++) begin
      slot_busy[s]    = 0;
      slot_free_at[s] = 0;
    end
    foreach (desc[i]) begin
      fgr_model_burst mb;
      mb = new();
      mb.desc  = desc[i];
      mb.exp   = new(desc[i].tag);
      mb.exp.num_chains = num_chains;
      if (post_at.exists(i)) mb.posted_at = post_at[i];
      queue.push_back(mb);
      all.push_back(mb);
      exp_q.push_back(mb.exp);
    end
    for (longint n = 0; n < longint'(scene.length); n++) step(n, scene);
    if (trace)
      foreach (hold_on_q[i])
        $display("model: DC hold from beat clock %0d to %0d (sample times %0d to %0d)", hold_on_q[i],
                 hold_off_q[i], hold_on_q[i] / 4, hold_off_q[i] / 4);
    foreach (all[i]) if (!all[i].finished)
      $display("model: tag %0d has no outcome by the end of the scene", all[i].desc.tag);
  endfunction

  function void step(longint n, fgr_scene scene);
    int  code_i[4], code_q[4], gain[4];
    bit  freeze[4];

    // SLOTS
    for (int s = 0; s < 2; s++) if (slot_busy[s] && slot_free_at[s] >= 0 && n >= slot_free_at[s])
      slot_busy[s] = 0;

    // STREAM READS, one beat per clock once TREADY is high
    if (stream_from > 0 && n >= stream_from)
      llr_committed = (llr_committed > 4) ? llr_committed - 4 : 0;

    // FIRMWARE
    if (n == abort_at) firmware_end(n, fgr_pkg::CAUSE_FW_ABORT);
    if (n == flush_at) firmware_end(n, fgr_pkg::CAUSE_FLUSH);

    // BANK SWAP
    if (acq == null && has_head(n) && !trig_taken && needs_swap(queue[0]) &&
        !slot_busy[0] && !slot_busy[1]) begin
      if (trace) $display("model %0d: bank swap for tag %0d", n, queue[0].desc.tag);
      activate(queue[0].desc.cfg);
    end

    // HEAD OF THE QUEUE
    if (acq == null && has_head(n) && !trig_taken && !needs_swap(queue[0])) begin
      fgr_model_burst head;
      longint wend;
      head = queue[0];
      wend = longint'(head.desc.window_start) + head.desc.window_len - 1;
      if (n > wend + fgr_pkg::DET_LAG + fgr_pkg::DET_Q) begin
        head.exp.rec.status = fgr_pkg::ST_TIMEOUT;
        head.exp.rec.cause  = head.tim_failed ? fgr_pkg::CAUSE_NO_TIMING : fgr_pkg::CAUSE_NONE;
        head.exp.rec.sidx   = wend;
        head.exp.rec.mod    = head.desc.mod;
        head.exp.rec.n_train = head.desc.n_train;
        head.finished       = 1;
        void'(queue.pop_front());
      end
    end

    // GAIN STEP HOLD ENDS
    // A gain step at sample time m ends the hold from beat clock 4·m - 1, which fe sees at
    // chain 3 of sample time m - 1 and det at sample time m - 3, so steps are looked for
    // three sample times ahead.
    for (longint m = n; m <= n + 3; m++) gain_step_hold(m, scene);

    // FRONT END AND DETECTOR
    for (int c = 0; c < 4; c++) begin
      freeze[c] = 0;
      foreach (freeze_on_q[i])
        if (4 * n + c >= freeze_on_q[i] && (freeze_off_q[i] < 0 || 4 * n + c < freeze_off_q[i]))
          freeze[c] = 1;
      fe.held[c] = 0;
      foreach (hold_on_q[i])
        if (4 * n + c >= hold_on_q[i] && (hold_off_q[i] < 0 || 4 * n + c < hold_off_q[i]))
          fe.held[c] = 1;
    end
    for (int c = 0; c < 4; c++) begin
      code_i[c] = scene.adc_i[c][n];
      code_q[c] = scene.adc_q[c][n];
      gain[c]   = scene.agc[c][n];
      fe.gain_next[c] = (n + 1 < longint'(scene.length)) ? scene.agc[c][n+1] : scene.agc[c][n];
    end
    fe.step(pc, code_i, code_q, gain, freeze);
    for (int c = 0; c < 4; c++) begin
      fe_re[c][n] = fe.x_re[c];
      fe_im[c][n] = fe.x_im[c];
      if (c < num_chains && pc.chain_mask[c] && fe.gain_step[c]) gain_log.push_back(n);
      sat_at[c][n] = c < num_chains && pc.chain_mask[c] && fe.sat[c];
    end

    // Saturation can end a burst early enough to lower the hold that det reads for this
    // sample time, so the bursts take the sample time before det does.
    gain_and_saturation(n);
    det.hold = 0;
    foreach (hold_on_q[i])
      if (4 * n + 14 >= hold_on_q[i] && (hold_off_q[i] < 0 || 4 * n + 14 < hold_off_q[i]))
        det.hold = 1;
    det.step(pc, fe, armed(n));
    if (trace && det.ev_trig) $display("model %0d: trig start %0d", n, det.trig_start);
    if (trace && det.ev_qual) $display("model %0d: qual r16 %0d %0d", n, det.r16_re, det.r16_im);
    if (trace && det.ev_rej) $display("model %0d: rej", n);

    // NCO EVENTS AND DEROTATION
    if (load_at == n) begin
      if (trace) $display("model %0d: nco load %0d slot %0d", n, coarse, load_slot);
      phase   = 0;
      inc     = coarse;
      est_slot_inc[load_slot] = coarse;
      owner   = load_slot;
      loaded  = 1;
      load_at = -1;
      commit_pending = 0;
      corr_target.delete();
      corr_dphase.delete();
      corr_dinc.delete();
    end
    if (commit_pending && n >= commit_target) begin
      inc = wrap24(inc + commit_resid);
      commit_pending = 0;
      commit_phase(commit_burst);
    end
    while (tail_at.size() > 0 && n >= tail_at[0]) begin
      fgr_model_burst tail_owner;
      tail_owner = tail_burst[0];
      tail_owner.tail_sample = n;
      if (tail_owner.slot == owner && loaded && load_at < 0) begin
        corr_target.push_back(n);
        corr_dphase.push_back(tail_dphase[0]);
        corr_dinc.push_back(tail_dinc[0]);
        tail_owner.tail_state = 1;
      end else begin
        tail_owner.tail_state = 2;
        if (trace) $display("model %0d: tail correction of tag %0d dropped", n, tail_owner.desc.tag);
      end
      void'(tail_at.pop_front());
      void'(tail_dphase.pop_front());
      void'(tail_dinc.pop_front());
      void'(tail_burst.pop_front());
    end
    while (corr_target.size() > 0 && n >= corr_target[0]) begin
      phase = wrap24(phase + (longint'(corr_dphase[0]) <<< 8));
      inc   = wrap24(inc + longint'(corr_dinc[0]));
      if (trace) $display("model %0d: loop correction dphase %0d dinc %0d inc %0d", n, corr_dphase[0],
                          corr_dinc[0], inc);
      void'(corr_target.pop_front());
      void'(corr_dphase.pop_front());
      void'(corr_dinc.pop_front());
    end
    inc_at[n] = inc;
    for (int c = 0; c < num_chains; c++) begin
      int xo, yo;
      fgr_model_cordic::rotate(fe.x_re[c], fe.x_im[c], int'(-(phase >>> 8)), xo, yo);
      rot_re[c][n] = int'(fgr_model_fe::clamp(xo, -32768, 32767));
      rot_im[c][n] = int'(fgr_model_fe::clamp(yo, -32768, 32767));
    end
    phase = wrap24(phase + inc);

    // TEMPLATE METRIC
    metric_at(n);

    // SEQUENCER EVENTS
    if (det.ev_trig) on_trigger(n);
    if (det.ev_qual) on_qualify(n, scene);
    if (det.ev_rej && trig_taken) begin
      trig_taken = 0;
      end_freeze(n, freeze_lag);
    end

    // FRONT WATCHDOG
    // A trigger or an acquisition that outlasts W counts as rejected or as a failed timing
    // search. The model places the expiry W sample times after the event that opened it.
    if (trig_taken && n == trig_taken_n + watchdog_period()) begin
      if (trace) $display("model %0d: pending trigger expired", n);
      trig_taken = 0;
      end_freeze(n, freeze_lag);
    end
    if (acq != null && n == acq.qual_n + watchdog_period() && n < acq.l_end + 65) begin
      if (trace) $display("model %0d: acquisition expired", n);
      timing_failed(n);
    end

    // TIMING, WINDOWS, PREFIX CORRELATION
    if (acq != null && n >= acq.l_early + 42 && n < acq.l_early + 65) early_decision(n);
    if (acq != null && n == acq.l_early + 65) early_window(n);
    if (acq != null && n == acq.l_late + 65) late_window(n);
    foreach (flight[i]) guard(flight[i], n);
    foreach (flight[i]) if (flight[i].slot == 0) windows(flight[i], n);
    foreach (flight[i]) if (flight[i].slot == 1) windows(flight[i], n);
    while (slot0_clocks.size() > 0 && slot0_clocks[0] < 4 * n) void'(slot0_clocks.pop_front());
    foreach (flight[i]) prefix(flight[i], n);
    foreach (flight[i]) signal_loss(flight[i], n);
    foreach (flight[i]) hand_over(flight[i], n);
  endfunction

  function longint watchdog_period();
    return 16 * longint'(pc.watchdog);
  endfunction

  function bit has_head(longint n);
    return queue.size() > 0 && queue[0].posted_at <= n;
  endfunction

  // Beat clock in which SAMPLE_CNT changes to sample time s.
  function longint count_clock(longint s);
    return 4 * s + end_lag - 1;
  endfunction

  // CTRL.abort ends the bursts in flight, the one in acquisition included. CTRL.flush
  // also ends every descriptor posted before it. The sample index is n, and a burst
  // with data symbols ends at a symbol boundary that the model does not place. The write
  // is taken in the first clock in which SAMPLE_CNT shows n, as the tests place it.
  function void firmware_end(longint n, fgr_pkg::fgr_cause_e cause);
    fgr_model_burst kept[$];
    if (trace) $display("model %0d: firmware %s", n, cause.name());

    // ACQUISITION, record ready once SAMPLE_CNT reaches n + 16
    if (acq != null) begin
      fw_record(acq, n, cause);
      acq.finished = 1;
      slot_free_at[acq.slot] = n + 1;
      foreach (freeze_off_q[i]) if (i == acq.freeze_index && freeze_off_q[i] < 0)
        freeze_off_q[i] = count_clock(n + 16);
      end_hold(acq, count_clock(n) + 1);
      acq = null;
    end

    // BURSTS IN FLIGHT
    foreach (flight[i]) begin
      if (flight[i].ended || flight[i].finished) continue;
      fw_record(flight[i], n, cause);
      flight[i].cut_at = n;
      flight[i].ended  = 1;
      end_hold(flight[i], count_clock(n) + 1);
    end
    if (cause != fgr_pkg::CAUSE_FLUSH) return;
    if (trig_taken) begin
      trig_taken = 0;
      end_freeze(n, freeze_lag);
    end
    foreach (queue[i]) begin
      if (queue[i].posted_at > n) begin
        kept.push_back(queue[i]);
      end else begin
        fw_record(queue[i], n, cause);
        queue[i].finished = 1;
      end
    end
    queue = kept;
  endfunction

  function void fw_record(fgr_model_burst b, longint n, fgr_pkg::fgr_cause_e cause);
    b.exp.rec.status  = fgr_pkg::ST_ABORTED;
    b.exp.rec.cause   = cause;
    b.exp.rec.sidx    = n;
    b.exp.rec.mod     = b.desc.mod;
    b.exp.rec.n_train = b.desc.n_train;
  endfunction

  function bit armed(longint n);
    fgr_model_burst head;
    longint wend;
    if (acq != null || !has_head(n) || n < arm_from) return 0;
    if (needs_swap(queue[0])) return 0;
    if (slot_busy[0] && slot_busy[1]) return 0;
    head = queue[0];
    wend = longint'(head.desc.window_start) + head.desc.window_len - 1;
    if (n < head.desc.window_start || n > wend + fgr_pkg::DET_LAG + fgr_pkg::DET_Q) return 0;

    // Armed only where ctl takes the trigger
    return ((n - fgr_pkg::DET_LAG - longint'(head.desc.window_start)) &
            ((longint'(1) << fgr_pkg::SIDX_W) - 1)) < longint'(head.desc.window_len);
  endfunction

  function void on_trigger(longint n);
    fgr_model_burst head;
    longint wend;
    if (!armed(n)) return;
    head = queue[0];
    wend = longint'(head.desc.window_start) + head.desc.window_len - 1;
    if (det.trig_start >= head.desc.window_start && det.trig_start <= wend) begin
      trig_taken       = 1;
      trig_taken_start = det.trig_start;
      trig_taken_n     = n;
      freeze_on_q.push_back(4 * n + freeze_lag);
      freeze_off_q.push_back(-1);
      hold_on_q.push_back(4 * n + freeze_lag);
      hold_off_q.push_back(-1);
    end
  endfunction

  // The freeze opened by the latest taken trigger ends at beat clock 4·n + lag.
  function void end_freeze(longint n, longint lag);
    if (freeze_off_q.size() > 0 && freeze_off_q[freeze_off_q.size()-1] < 0)
      freeze_off_q[freeze_off_q.size()-1] = 4 * n + lag;
    if (hold_off_q.size() > 0 && hold_off_q[hold_off_q.size()-1] < 0)
      hold_off_q[hold_off_q.size()-1] = 4 * n + lag;
  endfunction

  // A slot's hold ends with its last data window or with its outcome, whichever comes first.
  function void end_hold(fgr_model_burst b, longint clock);
    if (b.hold_index < 0 || b.hold_index >= hold_off_q.size()) return;
    if (hold_off_q[b.hold_index] < 0 || clock < hold_off_q[b.hold_index])
      hold_off_q[b.hold_index] = clock;
  endfunction

  // Hold end of a burst that a gain step at sample time m will abort.
  function void gain_step_hold(longint m, fgr_scene scene);
    if (m < 1 || m >= longint'(scene.length)) return;
    foreach (flight[i]) begin
      fgr_model_burst b;
      b = flight[i];
      if (b.ended || m < b.t_point || !before_last_window(b, 4 * m - 2)) continue;
      for (int c = 0; c < num_chains; c++)
        if (pc.chain_mask[c] && scene.agc[c][m] != scene.agc[c][m-1]) begin
          end_hold(b, 4 * m - 1);
          break;
        end
    end
  endfunction

  function int free_slot();
    return slot_busy[0] ? 1 : 0;
  endfunction

  function void on_qualify(longint n, fgr_scene scene);
    fgr_model_burst head;
    int             slot;
    slot = free_slot();

    // COARSE CFO, loaded whether or not the sequencer takes the detection
    coarse_cfo(n);
    load_at   = n + load_delay;
    load_slot = slot;
    if (!trig_taken) return;
    trig_taken = 0;

    // TRUNCATION OF BURSTS IN FLIGHT
    foreach (flight[i]) begin
      fgr_model_burst f;
      f = flight[i];
      if (f.ended) continue;
      if (trig_taken_start <= last_wend(f)) begin
        f.exp.rec.status = fgr_pkg::ST_TRUNCATED;
        f.exp.rec.cause  = fgr_pkg::CAUSE_PREAMBLE;
        f.exp.rec.sidx   = trig_taken_start;
        f.cut_at         = trig_taken_start;
        f.ended          = 1;
        end_hold(f, 4 * n + freeze_lag);
      end
    end

    // ACCEPT
    head = queue.pop_front();
    head.slot       = slot;
    head.nn         = nn;
    head.sym        = sym;
    head.trig_start = trig_taken_start;
    head.qual_n     = n;
    head.e_body     = trig_taken_start + 16 * cfg.stf_reps + cfg.cp;
    head.l_early    = head.e_body + 15 + ((cfg.cp < 16) ? cfg.cp : 16);
    head.l_late     = head.l_early + 24;
    head.l_end      = head.l_late;
    head.early_usable = 0;
    head.l_taken      = -1;
    head.guarded      = 0;
    head.cut_at     = -1;
    head.freeze_index = freeze_off_q.size() - 1;
    head.hold_index   = hold_off_q.size() - 1;
    head.theta        = 0;
    for (int c = 0; c < num_chains; c++)
      if (pc.chain_mask[c]) head.theta += 16 * det.floor_out(c);
    head.coarse       = int'(coarse);
    head.cfo_inc      = int'(coarse);
    slot_busy[slot]    = 1;
    slot_free_at[slot] = -1;
    acq = head;
    head.be = new(num_chains, fft_log2_max);
    head.be.start_burst(pc, tmap, head.desc.plan(slot));
    head.be.pilot.configure(pc, head.desc.n_sym);
  endfunction

  function longint last_wend(fgr_model_burst b);
    return b.t_point + longint'(b.desc.n_train + b.desc.n_sym - 1) * b.sym + b.nn - 1 + b.slip_n;
  endfunction

  // Angle of R16 with the empty-bin test in the ambiguity zone.
  function void coarse_cfo(longint n);
    int x, y, theta;
    longint theta_x;
    fgr_model_cordic::normalize(det.r16_re, det.r16_im, x, y);
    theta   = fgr_model_cordic::angle(x, y);
    theta_x = theta;
    if (theta >= 28672 || theta <= -28672) begin
      int verdict;
      verdict = empty_bins((n >= 15) ? (n - 15) / 16 : 0);
      if (theta >= 28672 && verdict < 0) theta_x = theta - 65536;
      if (theta <= -28672 && verdict > 0) theta_x = theta + 65536;
    end
    coarse = wrap24(16 * theta_x);
  endfunction

  // +1 positive, -1 negative, 0 tie, for the block of sample times 16j to 16j+15.
  function int empty_bins(longint j);
    longint pe, me;
    int     cos_tab[32], sin_tab[32];
    for (int m = 0; m < 32; m++) begin
      cos_tab[m] = fgr_math::round_int(256.0 * $cos(2.0 * fgr_math::PI * m / 32.0));
      sin_tab[m] = fgr_math::round_int(256.0 * $sin(2.0 * fgr_math::PI * m / 32.0));
    end
    pe = 0;
    me = 0;
    for (int c = 0; c < num_chains; c++) begin
      longint y0r, y0i, y15r, y15i, y6r, y6i, y9r, y9i;
      if (!pc.chain_mask[c]) continue;
      y0r = 0; y0i = 0; y15r = 0; y15i = 0; y6r = 0; y6i = 0; y9r = 0; y9i = 0;
      for (int k = 0; k < 16; k++) begin
        longint a, b, c1, s1, c13, s13;
        a   = fe_re[c][16*j+k];
        b   = fe_im[c][16*j+k];
        c1  = cos_tab[k];
        s1  = sin_tab[k];
        c13 = cos_tab[(13 * k) % 32];
        s13 = sin_tab[(13 * k) % 32];
        y0r  += (a * c1 + b * s1) >>> 8;
        y0i  += (b * c1 - a * s1) >>> 8;
        y15r += (a * c1 - b * s1) >>> 8;
        y15i += (b * c1 + a * s1) >>> 8;
        y6r  += (a * c13 + b * s13) >>> 8;
        y6i  += (b * c13 - a * s13) >>> 8;
        y9r  += (a * c13 - b * s13) >>> 8;
        y9i  += (b * c13 + a * s13) >>> 8;
      end
      pe += ((y0r >>> 6) ** 2) + ((y0i >>> 6) ** 2) + ((y9r >>> 6) ** 2) + ((y9i >>> 6) ** 2);
      me += ((y15r >>> 6) ** 2) + ((y15i >>> 6) ** 2) + ((y6r >>> 6) ** 2) + ((y6i >>> 6) ** 2);
    end
    return (pe < me) ? 1 : (pe > me) ? -1 : 0;
  endfunction

  // M(s) for s = n - 63 from the derotated stream.
  function void metric_at(longint n);
    longint s, total;
    s = n - 63;
    if (s < 0) return;
    total = 0;
    for (int c = 0; c < num_chains; c++) begin
      longint r_re, r_im;
      if (!pc.chain_mask[c]) continue;
      r_re = 0;
      r_im = 0;
      for (int t = 0; t < 64; t++) begin
        longint a, b, sr, si;
        a  = fgr_model_fe::clamp(rot_re[c][s+t] >>> 6, -511, 511);
        b  = fgr_model_fe::clamp(rot_im[c][s+t] >>> 6, -511, 511);
        sr = cfg.tap_re_neg[t] ? -1 : 1;
        si = cfg.tap_im_neg[t] ? -1 : 1;
        r_re += a * sr + b * si;
        r_im += b * sr - a * si;
      end
      total += ((r_re < 0) ? -r_re : r_re) + ((r_im < 0) ? -r_im : r_im);
    end
    metric[s] = total;
  endfunction

  // Peak, earliest start reaching it and the sum of the starts first to last.
  function void window_peak(longint first, longint last, output longint peak, output longint sp,
                            output longint sum);
    peak = -1;
    sum  = 0;
    sp   = first;
    for (longint s = first; s <= last; s++) begin
      longint m;
      m = (s >= 0) ? metric[s] : 0;
      sum += m;
      if (m > peak) begin
        peak = m;
        sp   = s;
      end
    end
  endfunction

  // Step 2 over a window of starts, 256·P > r·ΣM for the full 64.
  function bit peak_passes(longint peak, longint sum, longint starts);
    return 4 * starts * peak > (acq.nn == 64 ? 12 : 11) * sum;
  endfunction

  // Prior P0 over the history from L1 - 127 to the start before the window.
  function longint window_prior(longint last);
    longint prior;
    prior = 0;
    for (longint s = acq.l_early - 127; s <= last - 64; s++)
      if (s >= 0 && metric[s] > prior) prior = metric[s];
    return prior;
  endfunction

  // Repeat over the starts within span of one symbol period before the peak, and of two
  // periods with three or more training symbols: R for span 1, Rw for span 2. Starts before
  // A or before the first sample time read as 0, and one training symbol has no repeat.
  function longint window_repeat(longint sp, int span = 1);
    longint repeat_value;
    int     periods;
    periods      = (acq.desc.n_train >= 3) ? 2 : acq.desc.n_train - 1;
    repeat_value = 0;
    for (int back = 1; back <= periods; back++)
      for (longint s = sp - back * acq.sym - span; s <= sp - back * acq.sym + span; s++)
        if (s >= 0 && s >= acq.trig_start && metric[s] > repeat_value) repeat_value = metric[s];
    return repeat_value;
  endfunction

  // Prior sum S0 over the 64 starts L1 - 127 to L1 - 64, the same at every decision point.
  function longint prior_sum();
    longint total;
    total = 0;
    for (longint s = acq.l_early - 127; s <= acq.l_early - 64; s++) if (s >= 0) total += metric[s];
    return total;
  endfunction

  // A peak one period after a start of similar height. The late window also reads the wide
  // repeat, because training symbol 1's lobes can lie two starts from the body's peak.
  // The early window turns a peak down on height only when R also stands out of S0, because
  // its repeat starts usually lie in the short training.
  function bit window_repeated(bit late, longint peak, longint sp);
    longint repeat_value;
    repeat_value = window_repeat(sp);
    if (late) return 3 * repeat_value >= 2 * peak || 4 * window_repeat(sp, 2) >= 3 * peak;
    if (repeat_value >= peak) return 1;
    if (256 * repeat_value <= (acq.nn == 64 ? 12 : 11) * prior_sum()) return 0;
    return (acq.nn == 64) ? 3 * repeat_value >= 2 * peak : 5 * repeat_value >= 4 * peak;
  endfunction

  function bit window_clear(bit late, longint peak, longint sp);
    return 4 * window_prior(late ? acq.l_late : acq.l_early) < 5 * peak &&
           !window_repeated(late, peak, sp);
  endfunction

  // Energy Q(s) of the reduced samples s to s + 63 of the enabled chains.
  function longint window_energy(longint s);
    longint total;
    total = 0;
    for (int c = 0; c < num_chains; c++) begin
      if (!pc.chain_mask[c]) continue;
      for (longint t = s; t < s + 64; t++) begin
        longint a, b;
        if (t < 0) continue;
        a = fgr_model_fe::clamp(rot_re[c][t] >>> 6, -511, 511);
        b = fgr_model_fe::clamp(rot_im[c][t] >>> 6, -511, 511);
        total += ((a < 0) ? -a : a) + ((b < 0) ? -b : b);
      end
    end
    return total;
  endfunction

  // EARLY WINDOW
  // Steps 1 and 2 over the starts L1 - 63 to last, with P0 from L1 - 127 to L1 - 64 and R
  // and Q(sp) as for the full window. Before L1 coherence asks for 3·P > 2·Q(sp), because a
  // partial overlap of a start placed far early can pass 2·P > Q(sp) before the body arrives.
  function bit early_good(longint last, output longint peak, output longint sp,
                          output bit coherent, output bit usable);
    longint sum, energy;
    bit     passes, clear;
    window_peak(acq.l_early - 63, last, peak, sp, sum);
    energy   = window_energy(sp);
    passes   = peak_passes(peak, sum, last - acq.l_early + 64);
    clear    = window_clear(0, peak, sp);
    coherent = (last < acq.l_early) ? 3 * peak > 2 * energy : 2 * peak > energy;
    usable   = passes && clear;
    if (trace && last == acq.l_early)
      $display("model %0d: early window E %0d L %0d peak %0d at %0d, sum %0d, P0 %0d R %0d S0 %0d Q %0d",
               last + 65, acq.e_body, last, peak, sp, sum, window_prior(acq.l_early),
               window_repeat(sp), prior_sum(), energy);
    return usable && coherent && sp >= acq.e_body - 8;
  endfunction

  // Early decision at L = n - 65 before L1. The window is taken only once min(cp, 16)
  // starts after its peak have been seen.
  function void early_decision(longint n);
    longint last, peak, sp;
    bit     coherent, usable;
    last = n - 65;
    if (!early_good(last, peak, sp, coherent, usable)) return;
    if (sp > last - spread()) return;
    if (trace) $display("model %0d: early window taken at L1 - %0d", n, acq.l_early - last);
    early_take(n, last, peak, sp);
  endfunction

  // A good early window is taken at once, and its guard covers the starts from the end of
  // the peak's own spread up to 4 before training symbol 1 (N = 64) or up to sp + 83.
  function void early_window(longint n);
    longint peak, sp;
    bit     coherent, usable, good;
    good = early_good(acq.l_early, peak, sp, coherent, usable);
    acq.early_peak     = peak;
    acq.early_sp       = sp;
    acq.early_coherent = coherent;
    acq.early_usable   = usable;
    if (good) early_take(n, acq.l_early, peak, sp);
  endfunction

  function void early_take(longint n, longint last, longint peak, longint sp);
    acq.early_peak     = peak;
    acq.early_sp       = sp;
    acq.early_coherent = 1;
    acq.early_usable   = 1;
    acq.l_end          = acq.l_early;
    acq.l_taken        = last;
    set_guard(peak, sp + spread() + 1, (acq.nn == 64) ? sp + acq.sym - 4 : sp + 83, 0);
    timing(n, peak, sp, last);
  endfunction

  function longint spread();
    return (cfg.cp < 16) ? cfg.cp : 16;
  endfunction

  // LATE WINDOW
  // Both later choices report at once and guard the 32 starts after the late window.
  function void late_window(longint n);
    longint peak, sp, sum;
    bit     ahead;
    window_peak(acq.l_late - 63, acq.l_late, peak, sp, sum);
    ahead = acq.early_coherent && acq.early_sp < acq.l_late - 63 &&
            9 * acq.early_peak >= 8 * peak;
    if (trace)
      $display("model %0d: late window L %0d peak %0d at %0d, sum %0d, P0 %0d R %0d Rw %0d, ahead %0d",
               n, acq.l_late, peak, sp, sum, window_prior(acq.l_late), window_repeat(sp),
               window_repeat(sp, 2), ahead);
    acq.l_taken = acq.l_late;
    if (peak_passes(peak, sum, 64) && window_clear(1, peak, sp) && !ahead) begin
      set_guard(peak, (sp + 4 > acq.l_late + 1) ? sp + 4 : acq.l_late + 1, acq.l_late + 32, 1);
      timing(n, peak, sp, acq.l_early);
    end else if (acq.early_usable && acq.early_coherent && acq.early_peak >= peak) begin
      set_guard(acq.early_peak, acq.l_late + 1, acq.l_late + 32, 1);
      timing(n, acq.early_peak, acq.early_sp, acq.l_early);
    end else begin
      timing_failed(n);
    end
  endfunction

  function void set_guard(longint peak, longint first, longint last, bit late);
    acq.guarded    = 1;
    acq.guard_peak = peak;
    acq.guard_from = first;
    acq.guard_to   = last;
    acq.guard_late = late;
  endfunction

  // GUARD AND WITHDRAWAL
  // M(s) is known from the end of sample time s + 63, and a trip withdraws the timing 4
  // clocks after that end, or in the clock after o_tim_vld when that is later. A result of
  // the next search in the same clock puts the withdrawal one clock later.
  function void guard(fgr_model_burst b, longint n);
    while (b.guarded && !b.finished && b.guard_from <= b.guard_to && b.guard_from + 64 <= n) begin
      longint s, m;
      bit     trips;
      s = b.guard_from;
      m = metric[s];
      b.guard_from++;
      trips = (b.guard_late && b.nn != 64) ? 8 * m >= 9 * b.guard_peak : 2 * m >= 3 * b.guard_peak;
      if (!trips) continue;
      b.guarded = 0;
      withdraw(b, n, (4 * (s + 64) > b.tim_clock + 1) ? 4 * (s + 64) : b.tim_clock + 1);
      if (trace) $display("model %0d: guard of tag %0d trips at M(%0d) = %0d against peak %0d",
                          n, b.desc.tag, s, m, b.guard_peak);
    end
    if (b.guard_from > b.guard_to) b.guarded = 0;
  endfunction

  // The slot stops its windows, prefix correlations and commit in the withdrawal clock.
  // ctl ends a burst without an outcome as TIMEOUT NO_TIMING with the cut at SAMPLE_CNT + 1
  // of the clock in which it receives the withdrawal.
  function void withdraw(fgr_model_burst b, longint n, longint clock);
    longint ctl_clock, counter;
    if (clock == last_result_clock) clock++;
    b.withdrawn      = 1;
    b.withdraw_clock = clock;
    if (b.next_cpc < b.desc.n_train) b.next_cpc = b.desc.n_train;
    if (commit_pending && commit_burst == b && clock < 4 * (commit_target - 16)) commit_pending = 0;
    ctl_clock = clock + fail_lag - 1;
    counter   = (ctl_clock - end_lag + 1) / 4;
    if (trace) $display("model %0d: withdrawal of tag %0d in clock 4n+%0d, cut %0d", n,
                        b.desc.tag, clock - 4 * n, counter + 1);
    if (b.ended) return;
    b.exp.rec.status  = fgr_pkg::ST_TIMEOUT;
    b.exp.rec.cause   = fgr_pkg::CAUSE_NO_TIMING;
    b.exp.rec.sidx    = longint'(b.desc.window_start) + b.desc.window_len - 1;
    b.exp.rec.mod     = b.desc.mod;
    b.exp.rec.n_train = b.desc.n_train;
    b.cut_at          = counter + 1;
    b.ended           = 1;
    end_hold(b, ctl_clock + 1);
  endfunction

  // First path, timing point and prefix skip from the taken window's peak. The last path
  // is looked for up to last, L1 or the earlier L of an early decision.
  function void timing(longint n, longint peak, longint sp, longint last);
    longint f, last_path, skip;
    if (trace) $display("model %0d: taken peak %0d at %0d", n, peak, sp);
    f = sp;
    for (longint s = sp - cfg.fp_window; s <= sp; s++) begin
      if (s >= 0 && 16 * metric[s] > longint'(cfg.fp_frac) * peak) begin
        f = s;
        break;
      end
    end
    // First path held at the strongest path's prefix only while backoff < cp
    if (cfg.backoff < cfg.cp && f < sp - cfg.cp + 1 + cfg.backoff)
      f = sp - cfg.cp + 1 + cfg.backoff;
    for (int c = 0; c < 4; c++) begin
      acq.w_re[c] = fe.wp_re[c];
      acq.w_im[c] = fe.wp_im[c];
    end
    acq.t_point   = f - cfg.backoff;

    // PREFIX PAIRS LEFT OUT
    last_path = sp;
    for (longint s = last; s > sp; s--) begin
      if (16 * metric[s] > longint'(cfg.fp_frac) * peak) begin
        last_path = s;
        break;
      end
    end
    skip = last_path - f;
    if (skip < (cfg.cp >> 2)) skip = cfg.cp >> 2;
    if (skip > cfg.cp - 4) skip = cfg.cp - 4;
    acq.skip = int'(skip);
    if (trace) begin
      $display("model %0d: timing %0d, first path %0d, peak at %0d, last path %0d, D %0d", n,
               acq.t_point, f, sp, last_path, acq.skip);
      for (longint s = f - 3; s <= sp + 1; s++)
        if (s >= 0) $display("model %0d: M(%0d) = %0d, threshold %0d", n, s, metric[s],
                             longint'(cfg.fp_frac) * peak / 16);
    end

    // Gain steps count from the timing point, also those before the timing was known.
    foreach (gain_log[i]) begin
      if (gain_log[i] >= acq.t_point && !acq.ended) begin
        acq.exp.rec.status = fgr_pkg::ST_ABORTED;
        acq.exp.rec.cause  = fgr_pkg::CAUSE_GAIN_STEP;
        acq.exp.rec.sidx   = gain_log[i] + gain_lag;
        acq.cut_at         = gain_log[i];
        acq.ended          = 1;
        end_hold(acq, 4 * n + fail_lag);
      end
    end
    acq.u_tim      = n;
    acq.tim_clock  = 4 * n;
    last_result_clock = 4 * n;

    // ctl takes up the next head two clocks after the clock of i_tim_vld, shows WAIT there
    // and arms det in the clock after, two clocks later than after i_tim_fail.
    arm_from = n + (num_chains + 20 + 3) / 4;
    acq.sat_report = 4 * n + fail_lag - 1;
    acq.next_win   = 0;
    acq.last_clock = 4 * n;
    flight.push_back(acq);
    acq = null;
  endfunction

  // The descriptor goes back to its window without a record.
  function void timing_failed(longint n);
    last_result_clock = 4 * n;
    slot_busy[acq.slot] = 0;
    acq.tim_failed = 1;
    end_freeze(n, fail_lag);

    // ctl arms det in the clock after i_tim_fail, and det reads i_arm for sample time n two
    // clocks after the first beat of n, so the next NUM_CHAINS + 18 clocks stay unarmed.
    arm_from = n + (num_chains + 18 + 3) / 4;
    queue.push_front(acq);
    acq = null;
  endfunction

  // Windows taken in the clocks 4n to 4n+3, with the end of sample time n at clock 4n.
  function void windows(fgr_model_burst b, longint n);
    int total;
    total = b.desc.n_train + b.desc.n_sym;
    while (b.next_win < total) begin
      fgr_pkg::fgr_win_t win;
      longint start, wend, first, last, k, u;
      start = b.t_point + longint'(b.next_win) * sym + b.slip_n;
      wend  = start + nn - 1;
      if (b.ended && wend >= b.cut_at) begin
        b.next_win = total;
        return;
      end

      // TAKING CLOCK
      k = 4 * wend;
      if (k < b.tim_clock + 1) k = b.tim_clock + 1;
      if (k < b.last_clock + 1) k = b.last_clock + 1;
      if (b.slot == 1) foreach (slot0_clocks[i]) if (slot0_clocks[i] == k) k++;
      if (b.withdrawn && k >= b.withdraw_clock) begin
        b.next_win = total;
        return;
      end
      if (k >= 4 * (n + 1)) return;
      u = k / 4;

      win           = '0;
      win.tag.slot  = 1'(b.slot);
      win.tag.train = b.next_win < b.desc.n_train;
      win.tag.idx   = 12'(win.tag.train ? b.next_win : b.next_win - b.desc.n_train);
      win.tag.last  = b.next_win == total - 1;
      win.wend      = 32'(wend);
      win.base      = 10'(start % (2 << fft_log2_max));

      // LEAD PER CHAIN
      first = (start >>> 4) <<< 4;
      last  = ((wend >>> 4) <<< 4) + 15;
      if (last > u) last = u;
      for (int c = 0; c < 4; c++) begin
        int lead;
        lead = 15;
        if (c < num_chains) begin
          for (longint s = first; s <= last; s++) begin
            int a, m, lambda;
            a = rot_re[c][s] < 0 ? -rot_re[c][s] : rot_re[c][s];
            m = rot_im[c][s] < 0 ? -rot_im[c][s] : rot_im[c][s];
            if (a > m) m = a;
            lambda = 15 - bitlen(m);
            if (lambda < 0) lambda = 0;
            if (lambda < lead) lead = lambda;
          end
        end else begin
          lead = 0;
        end
        win.lead[c] = 4'(lead);
      end
      b.held_win.push_back(win);
      if (!win.tag.train) begin
        b.loss_wend.push_back(wend);
        b.loss_at.push_back((wend + LOSS_LAG > (k + 4) / 4) ? wend + LOSS_LAG : (k + 4) / 4);
      end
      if (trace) $display("model %0d: window wend %0d train %0d idx %0d lead %h base %0d clock 4n+%0d",
                          n, win.wend, win.tag.train, win.tag.idx, win.lead, win.base, k - 4 * n);
      b.last_clock = k;
      if (win.tag.train && win.tag.idx == 0) b.train0_wend = wend;
      b.win_clock.push_back(k + window_lag - 1);
      if (win.tag.last) begin
        b.last_win_clock = k + window_lag - 1;
        end_hold(b, k + window_lag);
      end
      if (b.slot == 0) slot0_clocks.push_back(k);
      b.next_win++;
      if (!win.tag.train && win.tag.idx >= 3) release_results(b, int'(win.tag.idx) - 3, wend, n);
    end
  endfunction

  // CARRIER LOOP AND SLIPS
  // The results of data symbol d leave with the window of data symbol d + 3. A result the
  // back end has not produced by then is never released.
  function void release_results(fgr_model_burst b, int d, longint wend, longint n);
    fgr_be_pilot pilot;
    pilot = b.be.pilot;
    if (d >= pilot.corr_vld.size()) begin
      b.late_results++;
      if (trace) $display("model %0d: result of data symbol %0d late, not released", n, d);
      return;
    end

    // CORRECTION AT THE NCO
    // The record counts every correction sent for the burst, also one that cfo refuses.
    if (pilot.corr_vld[d]) begin
      b.trim += pilot.corr_dinc[d];
      if (b.slot == owner && loaded && load_at < 0) begin
        corr_target.push_back(wend + LOOP_LAG);
        corr_dphase.push_back(pilot.corr_dphase[d]);
        corr_dinc.push_back(pilot.corr_dinc[d]);
        b.corr_taken++;
      end else begin
        b.corr_dropped++;
        if (trace) $display("model %0d: correction of data symbol %0d dropped", n, d);
      end
    end

    // SLIP AT SYNC
    if (pilot.slip_vld[d]) begin
      int next_n;
      next_n = b.slip_n + (pilot.slip_late[d] ? 1 : -1);
      if (b.slot == owner && b.next_win < b.desc.n_train + b.desc.n_sym &&
          next_n <= cfg.backoff && next_n >= cfg.backoff - cfg.cp) begin
        b.slip_n = next_n;
        b.slip_sym.push_back(d + 4);
        b.slip_late.push_back(pilot.slip_late[d]);
        if (trace) $display("model %0d: slip %s from data symbol %0d, offset %0d", n,
                            pilot.slip_late[d] ? "late" : "early", d + 4, b.slip_n);
      end else begin
        b.slip_dropped++;
        if (trace) $display("model %0d: slip of data symbol %0d dropped", n, d);
      end
    end
  endfunction

  // Prefix correlation per training symbol, fine CFO, residual phase and commit.
  function void prefix(fgr_model_burst b, longint n);
    longint p_t, e_t, re, im, l;
    int     x, y, phi, w, shift;
    if (b.next_cpc < b.desc.n_train && !b.finished) begin
      p_t = b.t_point + cfg.backoff - cfg.cp + longint'(b.next_cpc) * sym;
      e_t = p_t + sym - 1;
      if (n < e_t || n <= b.u_tim) return;
      re = 0;
      im = 0;
      for (int c = 0; c < num_chains; c++) begin
        if (!pc.chain_mask[c]) continue;
        for (int k = b.skip; k < cfg.cp; k++) begin
          longint a, bb, cc, d;
          a  = rot_re[c][p_t+nn+k];
          bb = rot_im[c][p_t+nn+k];
          cc = rot_re[c][p_t+k];
          d  = rot_im[c][p_t+k];
          re += a * cc + bb * d;
          im += bb * cc - a * d;
        end
      end
      w = fgr_model_det::bits_needed(re);
      if (fgr_model_det::bits_needed(im) > w) w = fgr_model_det::bits_needed(im);
      shift = (w > 24) ? w - 24 : 0;
      if (b.slot == owner && loaded) begin
        b.sum_re += re >>> shift;
        b.sum_im += im >>> shift;
        fgr_model_cordic::normalize(b.sum_re, b.sum_im, x, y);
        phi = fgr_model_cordic::angle(x, y);
        l   = cfg.fft_log2;
        b.resid = int'((256 * longint'(phi) + (longint'(1) << (l - 1))) >>> l);
        b.have_resid = 1;
        b.cfo_inc = int'(wrap24(longint'(b.coarse) + longint'(b.resid)));
        b.tph[b.next_cpc] = int'(fgr_model_cordic::wrap(
            ((longint'(b.next_cpc) * sym) * b.resid + 128) >>> 8, 16));
      end else begin
        b.tph[b.next_cpc] = 0;
      end
      if (trace) $display("model %0d: cpc idx %0d resid %0d tph %0d", n, b.next_cpc, b.resid,
                          b.tph[b.next_cpc]);
      b.next_cpc++;
      if (b.next_cpc == b.desc.n_train) begin
        longint r_time;
        r_time = ((e_t > b.u_tim) ? e_t : b.u_tim) + b.desc.n_train * cfg.cp + 2;
        b.commit_at = -1;
        for (int u = b.desc.n_train; u < b.desc.n_train + b.desc.n_sym; u++) begin
          longint p_u;
          p_u = b.t_point + cfg.backoff - cfg.cp + longint'(u) * sym;
          if (p_u - 16 >= r_time) begin
            b.commit_at = p_u;
            break;
          end
        end
        if (b.commit_at >= 0 && b.slot == owner && loaded) begin
          commit_pending = 1;
          commit_target  = b.commit_at;
          commit_resid   = b.have_resid ? b.resid : 0;
          commit_burst   = b;
        end
      end
    end
  endfunction

  // COMMIT PHASE
  function void commit_phase(fgr_model_burst b);
    longint twice;
    twice = 0;
    if (b.train0_wend >= 0) begin
      twice = 2 * (commit_target - b.train0_wend) + b.nn - 1;
      if (twice < 0) twice = 0;
      if (twice > 16383) twice = 16383;
    end
    b.cph = int'(fgr_model_cordic::wrap((commit_resid * twice + 256) >>> 9, 16));
    if (trace) $display("model: commit phase of tag %0d %0d", b.desc.tag, b.cph);
  endfunction

  // Hands emitted windows to the back-end model once nothing holds them.
  function void hand_over(fgr_model_burst b, longint n);
    while (b.held_win.size() > 0) begin
      fgr_pkg::fgr_win_t win;
      int re[4][512], im[4][512];
      longint start;
      win = b.held_win[0];
      if (win.tag.train && b.next_cpc <= win.tag.idx) return;
      if (!win.tag.train && n < longint'(win.wend) + admit_delay && !b.cut_moved) return;
      if (!win.tag.train && trig_taken && longint'(win.wend) >= trig_taken_start) return;
      void'(b.held_win.pop_front());
      start = longint'(win.wend) - nn + 1;
      for (int c = 0; c < 4; c++)
        for (int i = 0; i < 512; i++) begin
          re[c][i] = (c < num_chains && i < nn) ? rot_re[c][start+i] : 0;
          im[c][i] = (c < num_chains && i < nn) ? rot_im[c][start+i] : 0;
        end
      if (!win.tag.train && b.ended && longint'(win.wend) >= b.cut_at) begin
        b.be.drop_symbol();
      end else if (!win.tag.train && !has_room()) begin
        no_room(b, longint'(win.wend), n);
        b.be.drop_symbol();
      end else if (!win.tag.train) begin
        b.delivered++;
        b.exp.wend.push_back(win.wend);
        llr_committed += cfg.data_tones();
      end
      if (win.tag.train && win.tag.idx == 0) b.be.est.burst_inc = est_slot_inc[b.slot];
      if (!win.tag.train)
        b.be.data_increment(int'(inc_at[win.wend]), b.have_resid ? b.cfo_inc : 0, b.cph);
      b.be.push_window(win, re, im, win.tag.train ? b.tph[win.tag.idx[2:0]] : 0, int'(inc));
    end
    if (!b.finished && b.next_win >= b.desc.n_train + b.desc.n_sym &&
        (b.ended || b.next_cpc >= b.desc.n_train))
      close(b, n);
  endfunction

  // The room is known only when the test holds TREADY low up to stream_from. Otherwise the
  // stream is taken to keep up and every symbol finds room.
  function bit has_room();
    return stream_from <= 0 || 512 - llr_committed >= cfg.data_tones();
  endfunction

  // A symbol without room is dropped. A burst still running ends ABORTED OVERFLOW, and an
  // ended burst keeps its outcome and index. Either way the cut moves to the symbol's window
  // end, so the later windows are dropped without waiting for their admission and the
  // record follows.
  function void no_room(fgr_model_burst b, longint wend, longint n);
    if (trace) $display("model %0d: no room for window %0d of tag %0d", n, wend, b.desc.tag);
    if (!b.ended) begin
      b.exp.rec.status = fgr_pkg::ST_ABORTED;
      b.exp.rec.cause  = fgr_pkg::CAUSE_OVERFLOW;
      b.exp.rec.sidx   = n;
      b.ended          = 1;
      end_hold(b, 4 * n + end_lag);
    end
    b.cut_at    = wend;
    b.cut_moved = 1;
  endfunction

  // The corrections of the last three data symbols are summed and sent in the clock after
  // the last symbol's loop update, and cfo takes the sum at the next sample time unless
  // another slot owns the NCO or a coarse load is in progress by then. The model places the
  // loop update from the latency budget's bounds up to the eq pass, the pilot entries at
  // their beat rate, 20 clocks of eq and pilot's 40 or 52 clocks from its last pilot.
  function void tail_correction(fgr_model_burst b, longint n);
    fgr_be_pilot pilot;
    int          dphase, dinc, enabled, pilots, per_entry;
    longint      clocks;
    bit          any;
    pilot  = b.be.pilot;
    dphase = 0;
    dinc   = 0;
    any    = 0;
    for (int d = b.desc.n_sym - 3; d < b.desc.n_sym; d++) begin
      if (d < 0 || d >= pilot.corr_vld.size() || !pilot.corr_vld[d]) continue;
      dphase += pilot.corr_dphase[d];
      dinc   += pilot.corr_dinc[d];
      any     = 1;
    end
    if (!any) return;
    b.trim += dinc;
    enabled = 0;
    for (int c = 0; c < num_chains; c++) if (pc.chain_mask[c]) enabled++;
    pilots = 0;
    for (int k = 0; k <= b.nn / 2; k++) begin
      bit pilot_pair;
      pilot_pair = tmap[k].kind == fgr_pkg::TONE_PILOT;
      if (k > 0 && k < b.nn / 2 && tmap[b.nn - k].kind == fgr_pkg::TONE_PILOT) pilot_pair = 1;
      if (pilot_pair) pilots++;
    end
    per_entry = (num_chains == 1) ? 4 : ((enabled > 2) ? enabled : 2);
    clocks = 24 + enabled * b.nn + b.nn + 40 + pilots * per_entry + 20 + ((num_chains == 1) ? 40 : 52) + 2;
    tail_at.push_back(last_wend(b) + (clocks + 3) / 4);
    tail_dphase.push_back(dphase);
    tail_dinc.push_back(dinc);
    tail_burst.push_back(b);
  endfunction

  // Record of a burst whose last window has been handed over.
  function void close(fgr_model_burst b, longint n);
    logic [15:0]        evm;
    logic [15:0]        noise[4];
    fgr_pkg::fgr_cplx_t ratio[4];
    if (b.finished) return;
    b.be.finish_burst(evm, noise, ratio);
    if (!b.ended) tail_correction(b, n);
    while (b.be.llr_q.size() > 0) b.exp.llr.push_back(b.be.llr_q.pop_front());
    if (!b.ended) begin
      b.exp.rec.status = fgr_pkg::ST_DONE;
      b.exp.rec.cause  = fgr_pkg::CAUSE_NONE;
      b.exp.rec.sidx   = last_wend(b);
    end
    b.exp.rec.delivered = b.delivered;
    b.exp.rec.mod       = b.desc.mod;
    b.exp.rec.n_train   = b.desc.n_train;
    b.exp.rec.llr_count = b.delivered * cfg.data_tones() * fgr_pkg::bits_per_tone(b.desc.mod);
    if (b.exp.rec.status == fgr_pkg::ST_DONE) begin
      b.exp.rec.cfo     = int'(wrap24(longint'(b.cfo_inc) + b.trim));
      b.exp.rec.evm     = evm;
      b.exp.rec.img_off = b.be.est.img_off;
      for (int c = 0; c < 4; c++) begin
        bit on;
        on = c < num_chains && pc.chain_mask[c];
        b.exp.rec.w[c].re  = on ? 16'(b.w_re[c]) : 16'h0;
        b.exp.rec.w[c].im  = on ? 16'(b.w_im[c]) : 16'h0;
        b.exp.rec.ratio[c] = on ? ratio[c] : '0;
        b.exp.rec.noise[c] = on ? noise[c] : '0;
      end
    end
    b.finished = 1;
    slot_free_at[b.slot] = n + 4 * sym;

    // The record of a complete burst is ready when its last symbol has passed the latency
    // budget's steps. An ended burst is closed about two symbol periods after its end.
    begin
      longint ready_clock;
      if (!b.ended && last_wend(b) < n) ready_clock = 4 * last_wend(b) + latency_clocks(b);
      else ready_clock = 4 * (n + 2 * b.sym);
      foreach (freeze_off_q[i]) if (freeze_off_q[i] < 0 && i == b.freeze_index)
        freeze_off_q[i] = ready_clock + freeze_lag;
    end
    if (trace) $display("model %0d: record of tag %0d, freeze %0d from beat clock %0d to %0d", n,
                        b.desc.tag, b.freeze_index, freeze_on_q[b.freeze_index],
                        freeze_off_q[b.freeze_index]);
  endfunction

  // SIGNAL LOSS
  // Energy of the blocks 16j to 16j+15 of the front end's output, over the enabled chains.
  function longint block_energy(longint j);
    longint total;
    total = 0;
    if (j < 0) return 0;
    for (longint n = 16 * j; n < 16 * j + 16; n++)
      for (int c = 0; c < num_chains; c++) begin
        longint q_re, q_im;
        if (!pc.chain_mask[c]) continue;
        q_re = fe_re[c][n] >>> 4;
        q_im = fe_im[c][n] >>> 4;
        total += q_re * q_re + q_im * q_im;
      end
    return total;
  endfunction

  // Each data window is checked once, at its decision time, while its burst has no outcome.
  function void signal_loss(fgr_model_burst b, longint n);
    while (b.loss_at.size() > 0 && b.loss_at[0] <= n) begin
      longint wend, j, energy;
      wend = b.loss_wend.pop_front();
      void'(b.loss_at.pop_front());
      if (b.ended || b.finished) continue;
      j = (wend + 1) / 16 - 1;
      energy = 0;
      for (longint i = j - 3; i <= j; i++) energy += block_energy(i);
      if (trace) $display("model %0d: loss check wend %0d energy %0d threshold %0d", n, wend, energy,
                          b.theta);
      if (energy < b.theta) begin
        b.exp.rec.status = fgr_pkg::ST_TRUNCATED;
        b.exp.rec.cause  = fgr_pkg::CAUSE_LOST;
        b.exp.rec.sidx   = wend - b.nn + 1;
        b.cut_at         = wend - b.nn + 1;
        b.ended          = 1;
        b.loss_n         = n;
        end_hold(b, 4 * n + end_lag);
      end
    end
  endfunction

  // Sum of the latency budget's steps for the burst's numerology and schedule.
  function longint latency_clocks(fgr_model_burst b);
    longint enabled, entries;
    enabled = 0;
    for (int c = 0; c < num_chains; c++) if (pc.chain_mask[c]) enabled++;
    entries = 0;
    for (int k = 0; k <= b.nn / 2; k++) begin
      bit used;
      used = tmap[k].kind != fgr_pkg::TONE_NULL;
      if (k > 0 && k < b.nn / 2 && tmap[b.nn - k].kind != fgr_pkg::TONE_NULL) used = 1;
      if (used) entries++;
    end
    return 24 + enabled * b.nn + b.nn + 40 + entries * ((enabled > 2) ? enabled : 2) + 40;
  endfunction

  // GAIN STEPS AND SATURATION
  // Both count from the timing point until the last data window reaches ctl. ctl sees a
  // gain step of sample time n in beat clock 4n - 2, and the beat of chain c of sample
  // time n in 4n + c + 12. An event in the clock of a window still belongs to the window
  // before it.
  function bit before_last_window(fgr_model_burst b, longint clock);
    return b.last_win_clock < 0 || clock <= b.last_win_clock;
  endfunction

  function void gain_and_saturation(longint n);
    foreach (flight[i]) begin
      fgr_model_burst b;
      b = flight[i];
      if (b.ended || n < b.t_point) continue;

      // GAIN STEP
      if (before_last_window(b, 4 * n - 2))
        for (int c = 0; c < num_chains; c++) begin
          if (!pc.chain_mask[c] || !fe.gain_step[c]) continue;
          b.exp.rec.status = fgr_pkg::ST_ABORTED;
          b.exp.rec.cause  = fgr_pkg::CAUSE_GAIN_STEP;
          b.exp.rec.sidx   = n + gain_lag;
          b.cut_at         = n;
          b.ended          = 1;
          end_hold(b, 4 * n - 1);
          break;
        end
      if (b.ended) continue;

      // SATURATED BEATS
      // Beats up to the timing report are counted from the history once the report's
      // clock has passed. A window restarts the count for the beats after its clock.
      for (int c = 0; c < num_chains; c++) begin
        longint clock;
        clock = 4 * n + c + 12;
        if (b.sat_report >= 0) begin
          if (clock <= b.sat_report) continue;
          saturation_before_report(b);
          if (b.ended) break;
        end
        while (b.win_clock.size() > 0 && b.win_clock[0] < clock) begin
          void'(b.win_clock.pop_front());
          b.sat_count = 0;
        end
        if (!before_last_window(b, clock)) break;
        if (!sat_at[c][n]) continue;
        b.sat_count++;
        if (b.sat_count > cfg.sat_limit) begin
          b.exp.rec.status = fgr_pkg::ST_SATURATED;
          b.exp.rec.cause  = fgr_pkg::CAUSE_NONE;
          b.exp.rec.sidx   = n;
          b.cut_at         = n;
          b.ended          = 1;
          end_hold(b, 4 * n + end_lag);
          break;
        end
      end
      if (!b.ended && b.sat_report >= 0 && 4 * (n + 1) + 12 > b.sat_report)
        saturation_before_report(b);
    end
  endfunction

  // Saturated beats from F up to the report's clock, counted in the next one. With S the
  // SAMPLE_CNT of that clock, F is the latest of T, S - (N + cp - 1) and S - 254. Over
  // sat_limit the burst ends there with T as index and cut, and hold and freeze fall one
  // clock later.
  function void saturation_before_report(fgr_model_burst b);
    longint first, count, report, counter;
    report = b.sat_report;
    b.sat_report = -1;
    counter = (report - end_lag + 1) / 4;
    first = counter - 254;
    if (first < counter - (b.sym - 1)) first = counter - (b.sym - 1);
    if (first < b.t_point) first = b.t_point;
    if (first < 0) first = 0;
    count = 0;
    for (longint s = first; 4 * s + 12 <= report; s++)
      for (int c = 0; c < num_chains; c++)
        if (4 * s + c + 12 <= report && sat_at[c][s]) count++;
    if (trace) $display("model: tag %0d has %0d saturated beats from %0d up to its timing report",
                        b.desc.tag, count, first);
    if (count <= cfg.sat_limit) begin
      b.sat_count = int'(count);
      return;
    end
    b.exp.rec.status = fgr_pkg::ST_SATURATED;
    b.exp.rec.cause  = fgr_pkg::CAUSE_NONE;
    b.exp.rec.sidx   = b.t_point;
    b.cut_at         = b.t_point;
    b.ended          = 1;
    end_hold(b, report + 2);
    if (freeze_off_q[b.freeze_index] < 0) freeze_off_q[b.freeze_index] = report + 2;
  endfunction
endclass
