module tb_det #(
    parameter int NUM_CHAINS   = 4,
    parameter int FFT_LOG2_MAX = 9
);
  import fgr_pkg::*;

  // PLAN
  localparam int DET_LATENCY = 8;
  localparam int STF_REPS = 8;
  localparam int STF_LEN = 16 * STF_REPS;
  localparam int BURST_TAIL = 400;
  localparam int GAP = 700;
  localparam real SIGNAL_RMS = 2000.0;
  localparam real PI = 3.14159265358979;
  localparam int CLIP_LEVEL = 14336;
  localparam int THRESH = 8'h30;
  localparam int PLATEAU = 16;
  localparam int CW_WEIGHT = 8'h60;
  localparam int CW_LIMIT_NUM = 7;  // lag-4 and lag-6 limit, CW_LIMIT_NUM / CW_LIMIT_DEN of mag8(R)
  localparam int CW_LIMIT_DEN = 8;
  localparam real TONE_FREQ = 0.0419;  // cycles per sample
  localparam int WEAK_CW_SAMPLES = 20000;
  localparam int HOP_LEN = 1000;  // samples between changes of the hopping CW
  localparam int HOP_COUNT = 100;
  localparam int DC_TONE_SAMPLES = 10000;
  localparam int TONE_PAIRS = 6;
  localparam int TONE_PAIR_SAMPLES = 5000;
  localparam int EVEN_HOP_LEN = 1000;
  localparam int EVEN_HOPS = 48;
  localparam int PAIR_HOP_LEN = 2500;
  localparam int PAIR_HOPS = 16;
  localparam int STATION_ROUNDS = 32;
  localparam real STATION_CFO_LIMIT = 5.0e3;  // Hz
  localparam int SIGNAL_ROUNDS = 48;
  localparam int HIGH_SNR_BURSTS = 16;  // per CFO
  localparam real HIGH_SNR_CFO_LIMIT = 3.0e3;  // Hz
  localparam int COHERENCE_DEN = 64;  // a part's deficit may take 1/COHERENCE_DEN of its windows
  localparam int COHERENCE_FLOOR = 16;  // and COHERENCE_FLOOR times the summed floor
  localparam int FOREIGN_DEN = 4;  // a deficit over 1/FOREIGN_DEN marks a foreign part
  localparam int GAIN_STEP_BURSTS = 3;  // per place of the step, each with its own CFO

  logic                             clk = 1'b0;
  logic                             rst_n = 1'b0;
  fgr_cfg_t                         cfg;
  logic                             cs_vld;
  fgr_cs_t                          cs;
  logic                             arm;
  logic                             trig;
  logic      [    SIDX_W-1:0]       trig_start;
  logic                             qual;
  logic                             rej;
  logic                             r16_vld;
  fgr_corr_t                        r16;
  logic                             stf_end_vld;
  logic      [    SIDX_W-1:0]       stf_end;
  logic      [NUM_CHAINS-1:0][15:0] floor_out;
  logic      [          39:0]       qual_energy;

  always #5 clk = ~clk;

  fgr_det #(
      .NUM_CHAINS(NUM_CHAINS)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_cfg        (cfg),
      .i_cs_vld     (cs_vld),
      .i_cs         (cs),
      .i_arm        (arm),
      .o_trig       (trig),
      .o_trig_start (trig_start),
      .o_qual       (qual),
      .o_rej        (rej),
      .o_r16_vld    (r16_vld),
      .o_r16        (r16),
      .o_stf_end_vld(stf_end_vld),
      .o_stf_end    (stf_end),
      .o_qual_energy(qual_energy),
      .o_floor      (floor_out)
  );

  // STF, 16-point inverse DFT of the tabulated spectrum, unit average power
  real stf_re[16], stf_im[16];

  task automatic make_stf();
    real spec_re[16];
    real power;
    spec_re = '{
        0.0,
        -1.0,
        -1.0,
        1.0,
        1.0,
        1.0,
        1.0,
        0.0,
        0.0,
        0.0,
        1.0,
        -1.0,
        1.0,
        -1.0,
        -1.0,
        1.0
    };
    power = 0.0;
    for (int n = 0; n < 16; n++) begin
      stf_re[n] = 0.0;
      stf_im[n] = 0.0;
      // S(k) = s (1 + j)
      for (int k = 0; k < 16; k++) begin
        stf_re[n] += spec_re[k] * ($cos(2.0 * PI * k * n / 16.0) - $sin(2.0 * PI * k * n / 16.0));
        stf_im[n] += spec_re[k] * ($cos(2.0 * PI * k * n / 16.0) + $sin(2.0 * PI * k * n / 16.0));
      end
      power += stf_re[n] ** 2 + stf_im[n] ** 2;
    end
    power = power / 16.0;
    for (int n = 0; n < 16; n++) begin
      stf_re[n] /= $sqrt(power);
      stf_im[n] /= $sqrt(power);
    end
  endtask

  function automatic real gauss();
    real u1, u2;
    u1 = (real'($urandom) + 1.0) / 4294967297.0;
    u2 = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  // MODEL
  typedef enum int {
    EV_TRIG,
    EV_QUAL,
    EV_REJ,
    EV_END
  } event_e;

  typedef struct {
    event_e      kind;
    int unsigned cyc;
    longint      value;
    longint      r16_re;
    longint      r16_im;
    longint      n;
    int          above;   // A of a qualification
    int          above_first;  // A1 of a qualification
    int          source;  // R16 over 48, 32 or 16 products
    logic        narrowed;  // by the coherence test
  } event_t;

  event_t expected[$];
  event_t modelled[$];  // every qualification of the model, in order

  // floors after each sample time, checked in the clock of that sample's events
  typedef struct {
    int unsigned cyc;
    longint      n;
    longint      value[NUM_CHAINS];
  } floor_t;

  floor_t floor_queue[$];
  longint hist_re[NUM_CHAINS][$];
  longint hist_im[NUM_CHAINS][$];
  longint cs_hist_re[$], cs_hist_im[$];
  longint p_hist[$];
  longint pc[NUM_CHAINS], floor_m[NUM_CHAINS];
  longint idle_m[NUM_CHAINS];  // idle floor H_c, i_hold tied low
  int     settle_m[NUM_CHAINS];
  longint offset_re[NUM_CHAINS], offset_im[NUM_CHAINS];  // 8 times the blocked offset
  longint c_re, c_im;
  int state;  // 0 search, 1 qual, 2 plateau
  int qcount, above_count, pcount;
  longint r_re, r_im, l_re, l_im, l_parts, ps_sum, p_trigger, power_term;
  longint f_re, f_im, h_re, h_im, cw_parts, r23_re, r23_im, r3_re, r3_im, r16_sum_re, r16_sum_im;
  longint m_re, m_im, part_re, part_im, clean_re, clean_im;
  int     above_first;  // A1, above threshold among t+1 to t+16
  int     clean_parts, r16_source;
  logic   part_clean, cw_ok;
  int     r16_products[3] = '{0, 0, 0};  // qualifications with R16 over 48, 32 and 16 products
  int     r16_narrowed = 0;  // qualifications whose source the coherence test narrowed
  longint p_part[4];  // P(t), P(t+16), P(t+32), P(t+48)
  longint floor_trigger;  // summed floor at the trigger
  int     blanked_parts = 0;
  logic   k_flag, b_flag;
  int     blank_age = 16;  // sample times since a blanked beat, at most 16
  longint sidx = 0;

  // arm of a sample time, as in the clock two clocks after its first beat
  logic first_d1 = 1'b0, first_d2 = 1'b0, arm_taken = 1'b0;

  always @(posedge clk) begin
    first_d1 <= cs_vld && cs.first;
    first_d2 <= first_d1;
    if (first_d2) arm_taken <= arm;
  end

  function automatic longint mag(longint re, longint im);
    longint a, b;
    a = (re < 0) ? -re : re;
    b = (im < 0) ? -im : im;
    return (a > b) ? a + (b >> 1) : b + (a >> 1);
  endfunction

  // magnitude of the lag-4 and lag-6 rule
  function automatic longint mag8(longint re, longint im);
    longint a, b, folded;
    a = (re < 0) ? -re : re;
    b = (im < 0) ? -im : im;
    if (b > a) begin
      folded = a;
      a = b;
      b = folded;
    end
    folded = a - (a >> 3) + (b >> 1);
    return (folded > a) ? folded : a;
  endfunction

  // magnitude of the coherence test, four vectoring steps with a gain of 1.16368
  function automatic longint magc(longint re, longint im);
    longint a, b, x, y, x_next;
    a = (re < 0) ? -re : re;
    b = (im < 0) ? -im : im;
    x = (a > b) ? a : b;
    y = (a > b) ? b : a;
    for (int k = 1; k <= 4; k++) begin
      if (y >= 0) begin
        x_next = x + (y >>> k);
        y = y - (x >>> k);
      end else begin
        x_next = x - (y >>> k);
        y = y + (x >>> k);
      end
      x = x_next;
    end
    return x;
  endfunction

  function automatic int width_of(longint value);
    for (int w = 1; w < 63; w++) begin
      if (value >= -(64'sd1 <<< (w - 1)) && value < (64'sd1 <<< (w - 1))) return w;
    end
    return 63;
  endfunction

  // fe sample to the detector's 12 bits, rounded half up and clamped to +-2047
  function automatic longint reduce(longint x);
    longint rounded;
    rounded = (x + 8) >>> 4;
    if (rounded > 2047) return 2047;
    if (rounded < -2047) return -2047;
    return rounded;
  endfunction

  function automatic longint clamp(longint value);
    if (value > 2047) return 2047;
    if (value < -2047) return -2047;
    return value;
  endfunction

  // value with every bit below its 18 leading bits cleared
  function automatic longint leading18(longint value);
    int excess;
    excess = 0;
    for (int b = 18; b < 62; b++) if (value >= (64'sd1 <<< b)) excess = b - 17;
    return (value >>> excess) <<< excess;
  endfunction

  task automatic model_sample(longint fe_re[NUM_CHAINS], longint fe_im[NUM_CHAINS],
                              logic clip[NUM_CHAINS], logic blank[NUM_CHAINS],
                              int unsigned last_cyc);
    longint x_re[NUM_CHAINS], x_im[NUM_CHAINS];
    longint cs_re, cs_im, ls_re, ls_im, fs_re, fs_im, hs_re, hs_im, ps, p_total, level;
    longint x16_re, x16_im, x8_re, x8_im, x6_re, x6_im, x4_re, x4_im;
    logic blank_any;
    longint m, old_re, old_im, cap;
    logic above, clip_any;
    int width;
    event_t ev;
    logic keep_first, keep_second;
    logic coherent[3], foreign[3];
    int plateau_source;
    longint stretch_re[3], stretch_im[3];
    longint windows, deficit;
    cs_re = 0;
    cs_im = 0;
    ls_re = 0;
    ls_im = 0;
    fs_re = 0;
    fs_im = 0;
    hs_re = 0;
    hs_im = 0;
    ps = 0;
    clip_any = 1'b0;
    blank_any = 1'b0;
    p_total = 0;
    level = 0;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      x_re[c] = clamp(reduce(fe_re[c]) - (offset_re[c] >>> 3));
      x_im[c] = clamp(reduce(fe_im[c]) - (offset_im[c] >>> 3));
      offset_re[c] += x_re[c];
      offset_im[c] += x_im[c];
      if (blank[c]) begin
        x_re[c] = 0;
        x_im[c] = 0;
        offset_re[c] = 0;
        offset_im[c] = 0;
      end
    end
    for (int c = 0; c < NUM_CHAINS; c++) begin
      x16_re = hist_re[c][0];
      x16_im = hist_im[c][0];
      x8_re  = hist_re[c][8];
      x8_im  = hist_im[c][8];
      x6_re  = hist_re[c][10];
      x6_im  = hist_im[c][10];
      x4_re  = hist_re[c][12];
      x4_im  = hist_im[c][12];
      void'(hist_re[c].pop_front());
      void'(hist_im[c].pop_front());
      hist_re[c].push_back(x_re[c]);
      hist_im[c].push_back(x_im[c]);
      pc[c] = pc[c] + x_re[c] * x_re[c] + x_im[c] * x_im[c] - x16_re * x16_re - x16_im * x16_im;
      if (cfg.chain_mask[c]) begin
        cs_re += x_re[c] * x16_re + x_im[c] * x16_im;
        cs_im += x_im[c] * x16_re - x_re[c] * x16_im;
        ls_re += x_re[c] * x8_re + x_im[c] * x8_im;
        ls_im += x_im[c] * x8_re - x_re[c] * x8_im;
        fs_re += x_re[c] * x4_re + x_im[c] * x4_im;
        fs_im += x_im[c] * x4_re - x_re[c] * x4_im;
        hs_re += x_re[c] * x6_re + x_im[c] * x6_im;
        hs_im += x_im[c] * x6_re - x_re[c] * x6_im;
        blank_any |= blank[c];
        ps += x_re[c] * x_re[c] + x_im[c] * x_im[c];
        clip_any |= clip[c];
        p_total += pc[c];
        level += floor_m[c] >> 8;
      end
    end
    old_re = cs_hist_re.pop_front();
    old_im = cs_hist_im.pop_front();
    cs_hist_re.push_back(cs_re);
    cs_hist_im.push_back(cs_im);
    c_re = c_re + cs_re - old_re;
    c_im = c_im + cs_im - old_im;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (blank[c]) begin
        idle_m[c]   = (64'sd1 <<< 35) - 1;
        settle_m[c] = 320;
      end else if (state == 0) begin
        if (256 * pc[c] < idle_m[c]) begin
          idle_m[c] = idle_m[c] - ((idle_m[c] - 256 * pc[c]) >> 4);
        end else begin
          cap = (256 * pc[c] < 4 * idle_m[c]) ? 256 * pc[c] : 4 * idle_m[c];
          idle_m[c] = idle_m[c] + ((cap - idle_m[c]) >> 12);
        end
        if (idle_m[c] < 4096) idle_m[c] = 4096;
        if (settle_m[c] > 0) settle_m[c]--;
      end
    end
    if (state == 0) begin
      for (int c = 0; c < NUM_CHAINS; c++) begin
        if (256 * pc[c] < floor_m[c]) begin
          floor_m[c] = floor_m[c] - ((floor_m[c] - 256 * pc[c]) >> 4);
        end else begin
          cap = (256 * pc[c] < 4 * floor_m[c]) ? 256 * pc[c] : 4 * floor_m[c];
          floor_m[c] = floor_m[c] + ((cap - floor_m[c]) >> 12);
        end
        if (floor_m[c] < 4096) floor_m[c] = 4096;
      end
    end
    begin
      floor_t entry;
      entry.cyc = last_cyc + DET_LATENCY;
      entry.n   = sidx;
      for (int c = 0; c < NUM_CHAINS; c++) begin
        entry.value[c] = ((idle_m[c] >> 8) > 65535) ? 65535 : (idle_m[c] >> 8);
        if (settle_m[c] > 0 && ((floor_m[c] >> 8) > 65535 ? 65535 : (floor_m[c] >> 8)) <
            entry.value[c])
          entry.value[c] = ((floor_m[c] >> 8) > 65535) ? 65535 : (floor_m[c] >> 8);
      end
      floor_queue.push_back(entry);
    end
    m = mag(c_re, c_im);
    above = (32 * m > longint'(cfg.det_thresh) * leading18(level)) && (4 * m > p_total + p_hist[0]);
    void'(p_hist.pop_front());
    p_hist.push_back(p_total);
    ev.cyc = last_cyc + DET_LATENCY;
    ev.n = sidx;
    ev.value = 0;
    ev.r16_re = 0;
    ev.r16_im = 0;
    case (state)
      0: begin
        if (arm_taken && above) begin
          state = 1;
          qcount = 0;
          above_count = 0;
          p_trigger = p_total;
          p_part[0] = p_total;
          floor_trigger = level;
          ev.kind = EV_TRIG;
          ev.value = (sidx - 32) & 64'hFFFF_FFFF;
          expected.push_back(ev);
        end
      end
      1: begin
        if (qcount == 0) begin
          r_re = 0;
          r_im = 0;
          l_re = 0;
          l_im = 0;
          l_parts = 0;
          f_re = 0;
          f_im = 0;
          h_re = 0;
          h_im = 0;
          cw_parts = 0;
          part_clean = 1'b1;
          clean_parts = 0;
          m_re = 0;
          m_im = 0;
          part_re = 0;
          part_im = 0;
          clean_re = 0;
          clean_im = 0;
          r23_re = 0;
          r23_im = 0;
          r3_re = 0;
          r3_im = 0;
          ps_sum = 0;
          k_flag = 1'b0;
          b_flag = (blank_age < 16);
        end
        qcount++;
        r_re += cs_re;
        r_im += cs_im;
        part_re += cs_re;
        part_im += cs_im;
        if (qcount > 16) begin
          r23_re += cs_re;
          r23_im += cs_im;
        end
        if (qcount > 32) begin
          r3_re += cs_re;
          r3_im += cs_im;
        end
        l_re += ls_re;
        l_im += ls_im;
        f_re += fs_re;
        f_im += fs_im;
        m_re += fs_re;
        m_im += fs_im;
        h_re += hs_re;
        h_im += hs_im;
        // a part whose lag-4 or lag-6 products may take a blanked sample is left out
        if (blank_any || blank_age < 6) part_clean = 1'b0;
        if (qcount % 16 == 0) begin
          l_parts += leading18(mag(l_re, l_im));
          if (part_clean) begin
            cw_parts += mag8(f_re, f_im) + mag8(h_re, h_im);
            clean_re += part_re;
            clean_im += part_im;
            clean_parts++;
          end else begin
            blanked_parts++;
          end
          part_clean = 1'b1;
          part_re = 0;
          part_im = 0;
          l_re = 0;
          l_im = 0;
          f_re = 0;
          f_im = 0;
          h_re = 0;
          h_im = 0;
        end
        b_flag |= blank_any;
        ps_sum += ps;
        k_flag |= clip_any;
        above_count += int'(above);
        if (qcount == 16) above_first = above_count;
        if (qcount % 16 == 0) p_part[qcount/16] = p_total;
        if (qcount == DET_Q) begin
          power_term = 2 * ps_sum + ((p_trigger > p_total && !b_flag) ? p_trigger - p_total : 0);

          // with no clean part the whole-stretch lag-4 rule stands in
          if (clean_parts > 0) begin
            cw_ok = CW_LIMIT_NUM * mag8(clean_re, clean_im) > CW_LIMIT_DEN * cw_parts;
          end else begin
            cw_ok = 5 * mag(r_re, r_im) > 8 * mag(m_re, m_im);
          end

          // R16 source, plateau first
          keep_first = above_first == 16 && 16 * mag(r_re, r_im) >=
              15 * (mag(r_re - r23_re, r_im - r23_im) + mag(r23_re, r23_im));
          keep_second = above_first >= 8;
          plateau_source = keep_first ? 0 : (keep_second ? 1 : 2);

          // coherence of each part against the power of its two windows, scaled to magc
          stretch_re = '{r_re - r23_re, r23_re - r3_re, r3_re};
          stretch_im = '{r_im - r23_im, r23_im - r3_im, r3_im};
          for (int i = 0; i < 3; i++) begin
            windows = p_part[i+1] + p_part[i];
            windows = windows + (windows >> 3) + (windows >> 5) + (windows >> 7);
            deficit = windows - 2 * magc(stretch_re[i], stretch_im[i]);
            coherent[i] = COHERENCE_DEN * deficit <= windows +
                longint'(COHERENCE_DEN * COHERENCE_FLOOR) * floor_trigger;
            foreign[i] = FOREIGN_DEN * deficit > windows +
                longint'(FOREIGN_DEN * COHERENCE_FLOOR) * floor_trigger;
          end

          // a foreign part 1 leaves its blocker tail on the older samples of part 2, and with B
          // the plateau alone decides, because a blank zeroes the products that reach it
          if (b_flag) r16_source = plateau_source;
          else if (keep_first && coherent[0] && coherent[1] && coherent[2]) r16_source = 0;
          else if (keep_second && coherent[1] && coherent[2] && !foreign[0]) r16_source = 1;
          else r16_source = 2;
          case (r16_source)
            0: begin
              r16_sum_re = r_re;
              r16_sum_im = r_im;
            end
            1: begin
              r16_sum_re = r23_re;
              r16_sum_im = r23_im;
            end
            default: begin
              r16_sum_re = r3_re;
              r16_sum_im = r3_im;
            end
          endcase
          if (above_count >= int'(cfg.det_plateau) && 256 * mag(
                  r_re, r_im
              ) > 64 * power_term + 2 * longint'(cfg.det_cw) * l_parts &&
              cw_ok && !k_flag) begin
            r16_products[r16_source]++;
            if (r16_source != plateau_source) r16_narrowed++;
            width = (width_of(r16_sum_re) > width_of(r16_sum_im)) ? width_of(r16_sum_re) :
                width_of(r16_sum_im);
            ev.kind = EV_QUAL;
            ev.value = ps_sum;
            ev.above = above_count;
            ev.above_first = above_first;
            ev.source = r16_source;
            ev.narrowed = r16_source != plateau_source;
            ev.r16_re = (width > 24) ? (r16_sum_re >>> (width - 24)) : r16_sum_re;
            ev.r16_im = (width > 24) ? (r16_sum_im >>> (width - 24)) : r16_sum_im;
            modelled.push_back(ev);
            state = 2;
            pcount = 0;
          end else begin
            ev.kind = EV_REJ;
            state   = 0;
          end
          expected.push_back(ev);
        end
      end
      default: begin
        pcount++;
        if (!above || pcount == 256) begin
          ev.kind  = EV_END;
          ev.value = (sidx - 8) & 64'hFFFF_FFFF;
          expected.push_back(ev);
          state = 0;
        end
      end
    endcase
    blank_age = blank_any ? 0 : ((blank_age < 16) ? blank_age + 1 : 16);
    sidx++;
  endtask

  // DRIVER
  int unsigned cyc = 0;
  int errors = 0;
  int resets = 0;
  int seed;
  string outdir;
  bit verbose;

  bit blanking = 1'b0;  // beats of the next samples are blanked, as fe sends a gain step

  always_ff @(posedge clk) cyc <= cyc + 1;

  task automatic drive_sample(real x_re[NUM_CHAINS], real x_im[NUM_CHAINS]);
    /*verilator no_inline_task*/
    longint q_re[NUM_CHAINS], q_im[NUM_CHAINS];
    logic clip[NUM_CHAINS];
    logic blank[NUM_CHAINS];
    int unsigned last_cyc;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      q_re[c] = longint'(x_re[c]);
      q_im[c] = longint'(x_im[c]);
      clip[c] = (q_re[c] >= CLIP_LEVEL || q_re[c] <= -CLIP_LEVEL || q_im[c] >= CLIP_LEVEL
                 || q_im[c] <= -CLIP_LEVEL);
      if (q_re[c] > 16383) q_re[c] = 16383;
      if (q_re[c] < -16384) q_re[c] = -16384;
      if (q_im[c] > 16383) q_im[c] = 16383;
      if (q_im[c] < -16384) q_im[c] = -16384;
      blank[c] = blanking;
      if (!cfg.chain_mask[c] || blanking) begin
        q_re[c] = 0;
        q_im[c] = 0;
        clip[c] = 1'b0;
      end
      if (!cfg.chain_mask[c]) blank[c] = 1'b0;
    end
    for (int c = 0; c < NUM_CHAINS; c++) begin
      cs_vld <= 1'b1;
      cs.sidx <= SIDX_W'(sidx);
      cs.chain <= CHAIN_W'(c);
      cs.first <= (c == 0);
      cs.last <= (c == NUM_CHAINS - 1);
      cs.en <= cfg.chain_mask[c];
      cs.sat <= 1'b0;
      cs.clip <= clip[c];
      cs.blank <= blank[c];
      cs.x.re <= SAMPLE_W'(q_re[c]);
      cs.x.im <= SAMPLE_W'(q_im[c]);
      @(posedge clk);
    end
    // the last beat is sampled by the unit at this edge
    last_cyc = cyc;
    if (NUM_CHAINS < 4) begin
      cs_vld <= 1'b0;
      repeat (4 - NUM_CHAINS) @(posedge clk);
    end
    model_sample(q_re, q_im, clip, blank, last_cyc);
  endtask

  // SCENARIOS
  real noise_sigma = 0.0;

  task automatic noise_samples(int count);
    real x_re[NUM_CHAINS], x_im[NUM_CHAINS];
    repeat (count) begin
      for (int c = 0; c < NUM_CHAINS; c++) begin
        x_re[c] = noise_sigma * gauss();
        x_im[c] = noise_sigma * gauss();
      end
      drive_sample(x_re, x_im);
    end
  endtask

  task automatic cw_samples(int count, real amplitude, real freq);
    real x_re[NUM_CHAINS], x_im[NUM_CHAINS];
    for (int n = 0; n < count; n++) begin
      for (int c = 0; c < NUM_CHAINS; c++) begin
        x_re[c] = amplitude * $cos(2.0 * PI * freq * n + c) + noise_sigma * gauss();
        x_im[c] = amplitude * $sin(2.0 * PI * freq * n + c) + noise_sigma * gauss();
      end
      drive_sample(x_re, x_im);
    end
  endtask

  longint burst_start[$];

  task automatic burst(real amplitude, real cfo, int reset_at = -1, real tone = 0.0);
    /*verilator no_inline_task*/
    real x_re[NUM_CHAINS], x_im[NUM_CHAINS];
    real phase[NUM_CHAINS];
    real rot_re, rot_im, s_re, s_im;
    for (int c = 0; c < NUM_CHAINS; c++) phase[c] = 2.0 * PI * (real'($urandom) / 4294967296.0);
    burst_start.push_back(sidx);
    for (int n = 0; n < STF_LEN + BURST_TAIL; n++) begin
      if (n == reset_at) reset_unit();
      for (int c = 0; c < NUM_CHAINS; c++) begin
        if (n < STF_LEN) begin
          s_re = stf_re[n%16];
          s_im = stf_im[n%16];
        end else begin
          s_re = gauss() * 0.7071;
          s_im = gauss() * 0.7071;
        end
        rot_re = $cos(phase[c] + 2.0 * PI * cfo * n);
        rot_im = $sin(phase[c] + 2.0 * PI * cfo * n);
        x_re[c] = amplitude * (s_re * rot_re - s_im * rot_im) + noise_sigma * gauss() +
            tone * $cos(2.0 * PI * TONE_FREQ * n + c);
        x_im[c] = amplitude * (s_re * rot_im + s_im * rot_re) + noise_sigma * gauss() +
            tone * $sin(2.0 * PI * TONE_FREQ * n + c);
      end
      drive_sample(x_re, x_im);
    end
  endtask

  // Tone SNR sweep over the range where a tone holds the lag-16 rule on its own.
  task automatic weak_cw_sweep();
    int count_qual, count_trig;
    real tone;
    count_qual  = n_qual;
    count_trig  = n_trig;
    noise_sigma = SIGNAL_RMS / $sqrt(2.0);
    noise_samples(2000);
    for (int db = -3; db <= 6; db++) begin
      tone = SIGNAL_RMS * $sqrt(10.0 ** (real'(db) / 10.0));
      cw_samples(WEAK_CW_SAMPLES, tone, 0.0731 + 0.0113 * db);
    end
    noise_samples(GAP);
    idle();
    $display("MEASURE weak_cw_triggers %0d qualified %0d in %0d samples", n_trig - count_trig,
             n_qual - count_qual, 10 * WEAK_CW_SAMPLES);
    if (n_qual != count_qual) begin
      $display("ERROR weak CW qualified %0d times", n_qual - count_qual);
      errors++;
    end
  endtask

  // A CW whose frequency (within 9.5 MHz) and amplitude (100 to 600 codes) change every
  // HOP_LEN samples, over noise of 4 codes rms. A stretch across a change must not qualify.
  task automatic hopping_cw();
    real x_re[NUM_CHAINS], x_im[NUM_CHAINS];
    real freq, amplitude, phase;
    int count_qual, count_trig;
    count_qual  = n_qual;
    count_trig  = n_trig;
    noise_sigma = 8.0 * 4.0 / $sqrt(2.0);
    noise_samples(2000);
    for (int hop = 0; hop < HOP_COUNT; hop++) begin
      freq = 0.475 * (2.0 * real'($urandom) / 4294967296.0 - 1.0);
      amplitude = 8.0 * (100.0 + 500.0 * real'($urandom) / 4294967296.0);
      phase = 2.0 * PI * real'($urandom) / 4294967296.0;
      for (int n = 0; n < HOP_LEN; n++) begin
        for (int c = 0; c < NUM_CHAINS; c++) begin
          x_re[c] = amplitude * $cos(2.0 * PI * freq * n + phase + c) + noise_sigma * gauss();
          x_im[c] = amplitude * $sin(2.0 * PI * freq * n + phase + c) + noise_sigma * gauss();
        end
        drive_sample(x_re, x_im);
      end
    end
    noise_samples(GAP);
    idle();
    $display("MEASURE hopping_cw_triggers %0d qualified %0d in %0d samples", n_trig - count_trig,
             n_qual - count_qual, HOP_COUNT * HOP_LEN);
    if (n_qual != count_qual) begin
      $display("ERROR hopping CW qualified %0d times", n_qual - count_qual);
      errors++;
    end
  endtask

  // A CW steps down from 388 to 164 codes rms and from 1.63 to 1.44 MHz, and i_arm rises so
  // that the trigger falls near the step. The lag-16 products of the stretch then pair the
  // weak new tone with the strong old one, and |R| reaches about 1.4 S. The phase of the new
  // tone is one that lets the stretch pass a rule built on S alone.
  task automatic stepping_cw();
    real x_re[NUM_CHAINS], x_im[NUM_CHAINS];
    real jump[2] = '{5.76, 6.02};
    int count_qual, count_trig;
    count_qual  = n_qual;
    count_trig  = n_trig;
    noise_sigma = 8.0 * 4.0 / $sqrt(2.0);
    for (int offset = -1; offset <= 1; offset++) begin
      foreach (jump[k]) begin
        noise_samples(GAP);
        arm = 1'b0;
        for (int n = -600; n < 300; n++) begin
          for (int c = 0; c < NUM_CHAINS; c++) begin
            if (n < 0) begin
              x_re[c] = 8.0 * 388.0 * $cos(2.0 * PI * 0.0815 * n + c);
              x_im[c] = 8.0 * 388.0 * $sin(2.0 * PI * 0.0815 * n + c);
            end else begin
              x_re[c] = 8.0 * 164.0 * $cos(2.0 * PI * 0.072 * n + jump[k] + c);
              x_im[c] = 8.0 * 164.0 * $sin(2.0 * PI * 0.072 * n + jump[k] + c);
            end
            x_re[c] += noise_sigma * gauss();
            x_im[c] += noise_sigma * gauss();
          end
          if (n == offset) arm = 1'b1;
          drive_sample(x_re, x_im);
        end
      end
    end
    noise_samples(GAP);
    idle();
    $display("MEASURE stepping_cw_triggers %0d qualified %0d of 6", n_trig - count_trig,
             n_qual - count_qual);
    if (n_qual != count_qual) begin
      $display("ERROR stepping CW qualified %0d times", n_qual - count_qual);
      errors++;
    end
  endtask

  // A tone at an odd multiple of 1.25 MHz with a constant of about its power is periodic at
  // lag 16 and not at lag 8, and differs from an STF only in bin 0. It must not qualify.
  task automatic tone_with_dc();
    real x_re[NUM_CHAINS], x_im[NUM_CHAINS];
    real freq[2] = '{0.0625, -0.1875};
    int count_qual, count_trig;
    count_qual  = n_qual;
    count_trig  = n_trig;
    noise_sigma = 8.0 * 4.0 / $sqrt(2.0);
    noise_samples(GAP);
    foreach (freq[k]) begin
      for (int n = 0; n < DC_TONE_SAMPLES; n++) begin
        for (int c = 0; c < NUM_CHAINS; c++) begin
          x_re[c] = 8.0 * (300.0 * $cos(2.0 * PI * freq[k] * n + c) + 250.0 - 40.0 * c) +
              noise_sigma * gauss();
          x_im[c] = 8.0 * (300.0 * $sin(2.0 * PI * freq[k] * n + c) - 170.0 + 60.0 * c) +
              noise_sigma * gauss();
        end
        drive_sample(x_re, x_im);
      end
    end
    noise_samples(GAP);
    idle();
    $display("MEASURE tone_with_dc_triggers %0d qualified %0d in %0d samples", n_trig - count_trig,
             n_qual - count_qual, 2 * DC_TONE_SAMPLES);
    if (n_qual != count_qual) begin
      $display("ERROR tone with a constant qualified %0d times", n_qual - count_qual);
      errors++;
    end
  endtask

  // Full-scale offset steps drive the blocked sample past both clamps.
  task automatic offset_steps();
    real x_re[NUM_CHAINS], x_im[NUM_CHAINS];
    real level[3] = '{16383.0, -16384.0, 16383.0};
    int count_qual;
    count_qual = n_qual;
    foreach (level[k]) begin
      repeat (300) begin
        for (int c = 0; c < NUM_CHAINS; c++) begin
          x_re[c] = level[k];
          x_im[c] = -level[k];
        end
        drive_sample(x_re, x_im);
      end
    end
    noise_sigma = SIGNAL_RMS / $sqrt(2.0 * 100.0);
    noise_samples(GAP);
    idle();
    $display("MEASURE offset_steps_qualified %0d", n_qual - count_qual);
    if (n_qual != count_qual) begin
      $display("ERROR offset steps qualified");
      errors++;
    end
  endtask

  // Bursts under a tone: 20 dB below must qualify, 10 dB above must not.
  task automatic tone_under_burst();
    int count_qual;
    noise_sigma = SIGNAL_RMS / $sqrt(2.0 * 1000.0);
    noise_samples(2000);
    count_qual = n_qual;
    repeat (5) begin
      burst(SIGNAL_RMS, 0.0, -1, SIGNAL_RMS / 10.0);
      noise_samples(GAP);
    end
    idle();
    $display("MEASURE tone_20db_below_qualified %0d of 5", n_qual - count_qual);
    if (n_qual - count_qual != 5) begin
      $display("ERROR burst with a tone 20 dB below: %0d of 5 qualified", n_qual - count_qual);
      errors++;
    end
    count_qual = n_qual;
    repeat (5) begin
      burst(SIGNAL_RMS, 0.0, -1, SIGNAL_RMS * 3.1623);
      noise_samples(GAP);
    end
    idle();
    $display("MEASURE tone_10db_above_qualified %0d of 5", n_qual - count_qual);
    if (n_qual != count_qual) begin
      $display("ERROR burst under a tone 10 dB above qualified");
      errors++;
    end
  endtask

  // MONITOR
  int n_trig = 0, n_qual = 0, n_rej = 0, n_end = 0;
  event_t seen[$];
  event_t observed[$];  // the unit's own events, sample time from o_trig_start
  longint observed_trig_n = 0;
  longint last_rej_n = -1;
  longint rearm_max = 0;
  logic measure_rearm = 1'b0;

  function automatic longint to_long(logic [CORR_W-1:0] value);
    longint result;
    result = longint'({40'd0, value});
    if (value[CORR_W-1]) result = result - (64'sd1 <<< CORR_W);
    return result;
  endfunction

  task automatic check_event(event_e kind, longint value, longint r16_re, longint r16_im);
    event_t ev;
    if (expected.size() == 0) begin
      $display("ERROR unexpected event %s at cycle %0d", kind.name(), cyc);
      errors++;
      return;
    end
    ev = expected.pop_front();
    if (ev.kind != kind || ev.cyc != cyc || ev.value != value || ev.r16_re != r16_re
        || ev.r16_im != r16_im) begin
      if (errors < 20) begin
        $display(
            "ERROR event %s cycle %0d value %0d r16 (%0d,%0d), model %s n %0d cycle %0d value %0d r16 (%0d,%0d)",
            kind.name(), cyc, value, r16_re, r16_im, ev.kind.name(), ev.n, ev.cyc, ev.value,
            ev.r16_re, ev.r16_im);
      end
      errors++;
    end
    seen.push_back(ev);
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (trig) begin
        event_t ev;
        n_trig++;
        observed_trig_n = longint'(trig_start) + DET_LAG;
        ev.kind = EV_TRIG;
        ev.n = observed_trig_n;
        observed.push_back(ev);
        check_event(EV_TRIG, longint'(trig_start), 0, 0);
        if (last_rej_n >= 0 && seen[$].n - last_rej_n > rearm_max)
          rearm_max = seen[$].n - last_rej_n;
        last_rej_n = -1;
      end
      if (qual) begin
        event_t ev;
        ev.kind = EV_QUAL;
        ev.n = observed_trig_n + DET_Q;
        ev.r16_re = to_long(r16.re);
        ev.r16_im = to_long(r16.im);
        observed.push_back(ev);
        n_qual++;
        check_event(EV_QUAL, longint'(qual_energy), to_long(r16.re), to_long(r16.im));
      end
      if (rej) begin
        n_rej++;
        check_event(EV_REJ, 0, 0, 0);
        if (measure_rearm) last_rej_n = seen[$].n;
      end
      if (stf_end_vld) begin
        n_end++;
        check_event(EV_END, longint'(stf_end), 0, 0);
      end
      if (floor_queue.size() > 0 && floor_queue[0].cyc == cyc) begin
        floor_t entry;
        entry = floor_queue.pop_front();
        for (int c = 0; c < NUM_CHAINS; c++) begin
          if (longint'(floor_out[c]) != entry.value[c]) begin
            if (errors < 20) begin
              $display("ERROR floor chain %0d sample %0d is %0d, model %0d", c, entry.n,
                       floor_out[c], entry.value[c]);
            end
            errors++;
          end
        end
      end
      if (r16_vld != qual) begin
        $display("ERROR o_r16_vld differs from o_qual");
        errors++;
      end
      if (expected.size() > 0 && expected[0].cyc < cyc) begin
        $display("ERROR missing event %s of sample %0d", expected[0].kind.name(), expected[0].n);
        errors++;
        void'(expected.pop_front());
      end
    end
  end


  // RESULTS PER BURST
  int detected, missed;
  longint offset_min, offset_max, end_err_min, end_err_max;
  int above_min, above_sum;

  task automatic score_bursts(output int found, output int lost);
    longint start;
    logic   hit;
    found = 0;
    lost  = 0;
    while (burst_start.size() > 0) begin
      start = burst_start.pop_front();
      hit   = 1'b0;
      for (int k = 0; k < seen.size(); k++) begin
        // a trigger from signal-by-noise products while the STF enters the window still counts
        if (seen[k].kind == EV_QUAL && seen[k].n - DET_Q >= start - 16 && seen[k].n - DET_Q <= start + 79) begin
          hit = 1'b1;
          if (seen[k].above < above_min) above_min = seen[k].above;
          above_sum += seen[k].above;
          if (seen[k].n - DET_Q - start < offset_min) offset_min = seen[k].n - DET_Q - start;
          if (seen[k].n - DET_Q - start > offset_max) offset_max = seen[k].n - DET_Q - start;
          if (k + 1 < seen.size() && seen[k+1].kind == EV_END) begin
            if (seen[k+1].value - (start + STF_LEN) < end_err_min)
              end_err_min = seen[k+1].value - (start + STF_LEN);
            if (seen[k+1].value - (start + STF_LEN) > end_err_max)
              end_err_max = seen[k+1].value - (start + STF_LEN);
          end
        end
      end
      if (hit) begin
        found++;
      end else begin
        lost++;
        $display("NOTE burst at %0d missed, events nearby:", start);
        for (int k = 0; k < seen.size(); k++) begin
          if (seen[k].n > start - 100 && seen[k].n < start + 300) begin
            $display("NOTE   %s at %0d", seen[k].kind.name(), seen[k].n);
          end
        end
      end
    end
  endtask

  // Reset between two sample times, so the next beat follows in the first clock after reset.
  task automatic reset_unit();
    cs_vld <= 1'b0;
    rst_n  <= 1'b0;
    repeat (3) @(posedge clk);
    expected.delete();
    floor_queue.delete();
    for (int c = 0; c < NUM_CHAINS; c++) begin
      pc[c] = 0;
      floor_m[c] = (64'sd1 <<< 35) - 1;
      idle_m[c] = (64'sd1 <<< 35) - 1;
      settle_m[c] = 320;
      for (int k = 0; k < 16; k++) begin
        hist_re[c][k] = 0;
        hist_im[c][k] = 0;
      end
      offset_re[c] = 0;
      offset_im[c] = 0;
    end
    blank_age = 16;
    for (int k = 0; k < 16; k++) begin
      cs_hist_re[k] = 0;
      cs_hist_im[k] = 0;
      p_hist[k] = 0;
    end
    c_re  = 0;
    c_im  = 0;
    state = 0;
    resets++;
    rst_n <= 1'b1;
  endtask

  task automatic idle();
    cs_vld <= 1'b0;
    repeat (DET_LATENCY + 8) @(posedge clk);
  endtask

  // A noise-like burst of another station and, gap samples after its last sample, an STF burst
  // whose window opens lead samples before its start. i_arm follows the window as fgr_ctl opens
  // it. The second burst must qualify on a trigger whose estimated start lies in the window, the
  // only trigger that fgr_ctl takes. Triggers after the falling edge of the first burst are
  // counted. With one chain the noise alone can give one, so they are not an error by
  // themselves.
  task automatic burst_after_burst(int gap, int lead, int window_len, int rounds);
    real x_re[NUM_CHAINS], x_im[NUM_CHAINS];
    real level[3] = '{400.0, 800.0, 1600.0};
    real phase[NUM_CHAINS];
    real amplitude, cfo, s_re, s_im, rot_re, rot_im;
    longint last, start, open_at, t;
    int first_event, len, edge_triggers, tail_triggers, found;
    logic hit;
    edge_triggers = 0;
    tail_triggers = 0;
    found = 0;
    noise_sigma = 8.0 * 7.0 / $sqrt(2.0);
    for (int round = 0; round < rounds; round++) begin
      arm = 1'b0;
      noise_samples(600);
      first_event = observed.size();
      amplitude = 8.0 * level[round%3] / $sqrt(2.0);
      len = $urandom_range(500, 900);
      repeat (len) begin
        for (int c = 0; c < NUM_CHAINS; c++) begin
          x_re[c] = amplitude * gauss() + noise_sigma * gauss();
          x_im[c] = amplitude * gauss() + noise_sigma * gauss();
        end
        drive_sample(x_re, x_im);
      end
      last = sidx - 1;
      start = last + 1 + gap;
      open_at = start - lead;
      cfo = (30.0 + 50.0 * real'($urandom) / 4294967296.0) / 20000.0;
      for (int c = 0; c < NUM_CHAINS; c++) phase[c] = 2.0 * PI * real'($urandom) / 4294967296.0;
      for (int n = -gap; n < STF_LEN + 200 + 300; n++) begin
        for (int c = 0; c < NUM_CHAINS; c++) begin
          s_re = 0.0;
          s_im = 0.0;
          if (n >= 0 && n < STF_LEN) begin
            s_re = stf_re[n%16];
            s_im = stf_im[n%16];
          end else if (n >= STF_LEN && n < STF_LEN + 200) begin
            s_re = gauss() * 0.7071;
            s_im = gauss() * 0.7071;
          end
          rot_re = $cos(phase[c] + 2.0 * PI * cfo * n);
          rot_im = $sin(phase[c] + 2.0 * PI * cfo * n);
          x_re[c] = 8.0 * 400.0 * (s_re * rot_re - s_im * rot_im) + noise_sigma * gauss();
          x_im[c] = 8.0 * 400.0 * (s_re * rot_im + s_im * rot_re) + noise_sigma * gauss();
        end
        arm = (sidx >= open_at) && (sidx < open_at + window_len);
        drive_sample(x_re, x_im);
      end
      arm = 1'b0;
      idle();
      hit = 1'b0;
      for (int k = first_event; k < observed.size(); k++) begin
        if (observed[k].kind == EV_TRIG && observed[k].n > last && observed[k].n < last + 16) edge_triggers++;
        if (observed[k].kind == EV_TRIG && observed[k].n >= last + 16 && observed[k].n < start + 8) begin
          tail_triggers++;
          $display("NOTE trigger at %0d, %0d samples after the end of the first burst", observed[k].n,
                   observed[k].n - last);
        end
        t = observed[k].n - DET_Q;
        if (observed[k].kind == EV_QUAL && t - DET_LAG >= open_at && t - DET_LAG < open_at + window_len
            && t <= start + 79)
          hit = 1'b1;
      end
      if (hit) found++;
      else $display("NOTE burst at %0d after a gap of %0d missed", start, gap);
    end
    arm = 1'b1;
    $display("MEASURE burst_after_burst gap %0d found %0d/%0d edge_triggers %0d tail_triggers %0d",
             gap, found, rounds, edge_triggers, tail_triggers);
    if (found != rounds) begin
      $display("ERROR burst %0d samples after another: %0d of %0d found", gap, found, rounds);
      errors++;
    end
  endtask

  // Two tones on every chain over noise_sigma, the second turned by 2c + offset on chain c
  task automatic drive_pair(real first, real first_freq, real second, real second_freq,
                            real offset, longint n);
    real x_re[NUM_CHAINS], x_im[NUM_CHAINS];
    for (int c = 0; c < NUM_CHAINS; c++) begin
      x_re[c] = first * $cos(2.0 * PI * first_freq * real'(n) + c) +
          second * $cos(2.0 * PI * second_freq * real'(n) + 2.0 * c + offset) +
          noise_sigma * gauss();
      x_im[c] = first * $sin(2.0 * PI * first_freq * real'(n) + c) +
          second * $sin(2.0 * PI * second_freq * real'(n) + 2.0 * c + offset) +
          noise_sigma * gauss();
    end
    drive_sample(x_re, x_im);
  endtask

  // Triggers and qualifications since the counts given, of which none may qualify
  function automatic void no_qualification(string label, string what, int count_trig,
                                           int count_qual, int total, string unit);
    $display("MEASURE %s_triggers %0d qualified %0d in %0d %s", label, n_trig - count_trig,
             n_qual - count_qual, total, unit);
    if (n_qual != count_qual) begin
      $display("ERROR %s qualified %0d times", what, n_qual - count_qual);
      errors++;
    end
  endfunction

  // Two tones on together, one at an odd and one at an even multiple of 1.25 MHz, within
  // 1.5 dB of each other, over noise of 4 codes rms. Their lag-8 products cancel.
  task automatic tone_pair();
    int odd[8] = '{1, 3, 5, 7, -1, -3, -5, -7};
    int even[6] = '{2, 4, 6, -2, -4, -6};
    real first, second, first_freq, second_freq;
    int count_qual, count_trig;
    count_qual  = n_qual;
    count_trig  = n_trig;
    noise_sigma = 8.0 * 4.0 / $sqrt(2.0);
    noise_samples(GAP);
    for (int segment = 0; segment < TONE_PAIRS; segment++) begin
      if (segment == 0) begin
        first_freq  = 3.0 / 16.0;
        second_freq = -2.0 / 16.0;
      end else begin
        first_freq  = real'(odd[$urandom_range(0, 7)]) / 16.0;
        second_freq = real'(even[$urandom_range(0, 5)]) / 16.0;
      end
      first = 8.0 * (150.0 + 250.0 * real'($urandom) / 4294967296.0);
      second = first * (10.0 ** ((3.0 * real'($urandom) / 4294967296.0 - 1.5) / 20.0));
      for (int n = 0; n < TONE_PAIR_SAMPLES; n++) begin
        drive_pair(first, first_freq, second, second_freq, segment, n);
      end
    end
    noise_samples(GAP);
    idle();
    no_qualification("tone_pair", "tone pair", count_trig, count_qual,
                     TONE_PAIRS * TONE_PAIR_SAMPLES, "samples");
  endtask

  // Two tones, one steady at -8.75 MHz and one within 0.75 dB of it that moves every
  // EVEN_HOP_LEN samples to another even multiple of 1.25 MHz, over noise of 4 codes rms. Every
  // frequency keeps the phase it would have had from the first sample, so a change also jumps
  // in phase. A change between the classes 0 and 2 mod 4 inside a stretch cancels the even
  // tone's lag-4 sum over the stretch.
  task automatic tone_pair_even_hops();
    int even[6] = '{2, 4, 6, -2, -4, -6};
    int pick, last_pick;
    real steady, moving, moving_freq;
    int count_qual, count_trig;
    longint n;
    count_qual  = n_qual;
    count_trig  = n_trig;
    noise_sigma = 8.0 * 4.0 / $sqrt(2.0);
    noise_samples(GAP);
    steady = 8.0 * 210.0;
    last_pick = -1;
    n = 0;
    for (int hop = 0; hop <= EVEN_HOPS; hop++) begin
      do pick = $urandom_range(0, 5); while (pick == last_pick);
      last_pick = pick;
      moving_freq = real'(even[pick]) / 16.0;
      moving = steady * (10.0 ** ((1.5 * real'($urandom) / 4294967296.0 - 0.75) / 20.0));
      repeat (EVEN_HOP_LEN) begin
        drive_pair(steady, -7.0 / 16.0, moving, moving_freq, 0.0, n);
        n++;
      end
    end
    noise_samples(GAP);
    idle();
    no_qualification("tone_pair_even_hops", "tone pair with a moving even tone", count_trig,
                     count_qual, EVEN_HOPS, "changes");
  endtask

  // Two tones that both move every PAIR_HOP_LEN samples, to a new odd and a new even multiple
  // of 1.25 MHz, the first at 150 to 400 codes and the second within 1.5 dB of it, over noise
  // of 4 codes rms.
  task automatic tone_pair_both_hop();
    int odd[8] = '{1, 3, 5, 7, -1, -3, -5, -7};
    int even[6] = '{2, 4, 6, -2, -4, -6};
    int odd_pick, even_pick, last_odd, last_even;
    real first, second, first_freq, second_freq;
    int count_qual, count_trig;
    longint n;
    count_qual  = n_qual;
    count_trig  = n_trig;
    noise_sigma = 8.0 * 4.0 / $sqrt(2.0);
    noise_samples(GAP);
    last_odd = -1;
    last_even = -1;
    n = 0;
    for (int hop = 0; hop <= PAIR_HOPS; hop++) begin
      do odd_pick = $urandom_range(0, 7); while (odd_pick == last_odd);
      do even_pick = $urandom_range(0, 5); while (even_pick == last_even);
      last_odd = odd_pick;
      last_even = even_pick;
      first_freq = real'(odd[odd_pick]) / 16.0;
      second_freq = real'(even[even_pick]) / 16.0;
      first = 8.0 * (150.0 + 250.0 * real'($urandom) / 4294967296.0);
      second = first * (10.0 ** ((3.0 * real'($urandom) / 4294967296.0 - 1.5) / 20.0));
      repeat (PAIR_HOP_LEN) begin
        drive_pair(first, first_freq, second, second_freq, 0.0, n);
        n++;
      end
    end
    noise_samples(GAP);
    idle();
    no_qualification("tone_pair_both_hop", "tone pair moving at once", count_trig, count_qual,
                     PAIR_HOPS, "changes");
  endtask

  // The STF burst after another signal: eight periods at 400 codes and 200 samples of
  // noise-like signal under a CFO of cycles per sample, armed for its first 96 samples, with
  // noise of the given sigma drawn when add_noise is set.
  task automatic stf_after_signal(real phase[NUM_CHAINS], real cycles, bit add_noise, real noise,
                                  output longint start);
    real x_re[NUM_CHAINS], x_im[NUM_CHAINS];
    real s_re, s_im, rot_re, rot_im;
    start = sidx;
    arm = 1'b1;
    for (int n = 0; n < STF_LEN + 200; n++) begin
      for (int c = 0; c < NUM_CHAINS; c++) begin
        if (n < STF_LEN) begin
          s_re = stf_re[n%16];
          s_im = stf_im[n%16];
        end else begin
          s_re = gauss() * 0.7071;
          s_im = gauss() * 0.7071;
        end
        rot_re = $cos(phase[c] + 2.0 * PI * cycles * n);
        rot_im = $sin(phase[c] + 2.0 * PI * cycles * n);
        x_re[c] = 8.0 * 400.0 * (s_re * rot_re - s_im * rot_im);
        x_im[c] = 8.0 * 400.0 * (s_re * rot_im + s_im * rot_re);
        if (add_noise) begin
          x_re[c] += noise * gauss();
          x_im[c] += noise * gauss();
        end
      end
      if (n == 96) arm = 1'b0;
      drive_sample(x_re, x_im);
    end
  endtask

  // Another station's burst of 400 or 600 codes rms, noise-like and seen by every chain with its
  // own phase, ends 0 to 15 samples before an STF burst of 400 codes rms, with no other noise.
  // i_arm rises arm_lead samples before the STF's first sample s0. A trigger from s0 to s0+15
  // pairs the STF with the other burst in its window, and only some endings of the other burst
  // give one. With i_arm rising at s0, the last 32 samples of that burst are therefore drawn
  // again until a float copy of the blocker and of the second threshold rule puts the first
  // sample above threshold before s0+12. A limit of zero only measures.
  task automatic cfo_after_station(int rounds, int arm_lead, real limit_hz);
    real x_re[NUM_CHAINS], x_im[NUM_CHAINS];
    real phase[NUM_CHAINS], other_phase[NUM_CHAINS];
    real level[2] = '{400.0, 600.0};
    real tail_re[32], tail_im[32];
    real blocker_re[NUM_CHAINS], blocker_im[NUM_CHAINS];
    real region_re[NUM_CHAINS][64], region_im[NUM_CHAINS][64];
    real amplitude, cfo, s_re, s_im, rot_re, rot_im, error_hz, model_error_hz;
    real blocked_re, blocked_im, c_sum_re, c_sum_im, p_now, p_old;
    real early_max, late_max, model_max, ahead_max, model_ahead_max;
    longint start, t;
    int gap, len, found, early, ahead, first_event, first_model, offset_min, offset_max, tries;
    int first_k;
    found = 0;
    ahead = 0;
    ahead_max = 0.0;
    model_ahead_max = 0.0;
    early = 0;
    early_max = 0.0;
    late_max = 0.0;
    model_max = 0.0;
    offset_min = 1000;
    offset_max = -1000;
    noise_sigma = 0.0;
    for (int round = 0; round < rounds; round++) begin
      arm = 1'b0;
      noise_samples(300);
      first_event = observed.size();
      first_model = modelled.size();
      amplitude = 8.0 * level[round/16%2] / $sqrt(2.0);
      for (int c = 0; c < NUM_CHAINS; c++) begin
        other_phase[c] = 2.0 * PI * real'($urandom) / 4294967296.0;
        phase[c] = 2.0 * PI * real'($urandom) / 4294967296.0;
        blocker_re[c] = 0.0;
        blocker_im[c] = 0.0;
      end
      gap = round % 16;
      cfo = (real'($urandom_range(0, 400)) - 200.0) * 1.0e3;

      // body of the other burst, with the float blocker alongside
      len = $urandom_range(300, 600);
      for (int n = 0; n < len - 32; n++) begin
        s_re = amplitude * gauss();
        s_im = amplitude * gauss();
        for (int c = 0; c < NUM_CHAINS; c++) begin
          x_re[c] = s_re * $cos(other_phase[c]) - s_im * $sin(other_phase[c]);
          x_im[c] = s_re * $sin(other_phase[c]) + s_im * $cos(other_phase[c]);
          blocked_re = x_re[c] / 16.0 - blocker_re[c] / 8.0;
          blocked_im = x_im[c] / 16.0 - blocker_im[c] / 8.0;
          blocker_re[c] += blocked_re;
          blocker_im[c] += blocked_im;
        end
        drive_sample(x_re, x_im);
      end

      // ending of the other burst that triggers early
      first_k = -1;
      tries = 0;
      while (first_k < 0 || first_k > 11) begin
        for (int n = 0; n < 32; n++) begin
          tail_re[n] = amplitude * gauss();
          tail_im[n] = amplitude * gauss();
        end
        for (int c = 0; c < NUM_CHAINS; c++) begin
          blocked_re = blocker_re[c];
          blocked_im = blocker_im[c];
          for (int n = 0; n < 32 + gap + 16; n++) begin
            s_re = 0.0;
            s_im = 0.0;
            if (n < 32) begin
              s_re = tail_re[n] * $cos(other_phase[c]) - tail_im[n] * $sin(other_phase[c]);
              s_im = tail_re[n] * $sin(other_phase[c]) + tail_im[n] * $cos(other_phase[c]);
            end else if (n >= 32 + gap) begin
              rot_re = $cos(phase[c] + 2.0 * PI * cfo / 20.0e6 * (n - 32 - gap));
              rot_im = $sin(phase[c] + 2.0 * PI * cfo / 20.0e6 * (n - 32 - gap));
              s_re = 8.0 * 400.0 * (stf_re[n-32-gap] * rot_re - stf_im[n-32-gap] * rot_im);
              s_im = 8.0 * 400.0 * (stf_re[n-32-gap] * rot_im + stf_im[n-32-gap] * rot_re);
            end
            region_re[c][n] = s_re / 16.0 - blocked_re / 8.0;
            region_im[c][n] = s_im / 16.0 - blocked_im / 8.0;
            blocked_re += region_re[c][n];
            blocked_im += region_im[c][n];
          end
        end
        for (int k = 0; k < 16 && first_k < 0; k++) begin
          c_sum_re = 0.0;
          c_sum_im = 0.0;
          p_now = 0.0;
          p_old = 0.0;
          for (int c = 0; c < NUM_CHAINS; c++) begin
            for (int m = 32 + gap + k - 15; m <= 32 + gap + k; m++) begin
              c_sum_re += region_re[c][m] * region_re[c][m-16] +
                  region_im[c][m] * region_im[c][m-16];
              c_sum_im += region_im[c][m] * region_re[c][m-16] -
                  region_re[c][m] * region_im[c][m-16];
              p_now += region_re[c][m] ** 2 + region_im[c][m] ** 2;
              p_old += region_re[c][m-16] ** 2 + region_im[c][m-16] ** 2;
            end
          end
          if (4.0 * $sqrt(c_sum_re ** 2 + c_sum_im ** 2) > 1.1 * (p_now + p_old)) first_k = k;
        end
        tries++;
        if (tries == 300 || arm_lead > 0) break;
      end
      for (int n = 0; n < 32 + gap; n++) begin
        for (int c = 0; c < NUM_CHAINS; c++) begin
          x_re[c] = 0.0;
          x_im[c] = 0.0;
          if (n < 32) begin
            x_re[c] = tail_re[n] * $cos(other_phase[c]) - tail_im[n] * $sin(other_phase[c]);
            x_im[c] = tail_re[n] * $sin(other_phase[c]) + tail_im[n] * $cos(other_phase[c]);
          end
        end
        arm = (32 + gap - n <= arm_lead);
        drive_sample(x_re, x_im);
      end

      stf_after_signal(phase, cfo / 20.0e6, 1'b0, 0.0, start);
      arm = 1'b0;
      noise_samples(100);
      idle();

      // coarse CFO of the qualified trigger, from the unit and from the model
      for (int k = first_model; k < modelled.size(); k++) begin
        t = modelled[k].n - DET_Q;
        if (t < start - arm_lead || t > start + 79) continue;
        model_error_hz = cfo_error(modelled[k].r16_re, modelled[k].r16_im, cfo);
        if (model_error_hz > model_max) model_max = model_error_hz;
        if (t < start - 1 && model_error_hz > model_ahead_max) model_ahead_max = model_error_hz;
        if (verbose)
          $display("NOTE gap %0d level %0d tries %0d model trigger s0 + %0d A1 %0d error %.0f Hz", gap,
                   int'(level[round/16%2]), tries, t - start, modelled[k].above_first,
                   model_error_hz);
        break;
      end
      for (int k = first_event; k < observed.size(); k++) begin
        if (observed[k].kind != EV_QUAL) continue;
        t = observed[k].n - DET_Q;
        if (t < start - arm_lead || t > start + 79) continue;
        error_hz = cfo_error(observed[k].r16_re, observed[k].r16_im, cfo);
        found++;
        if (t < start - 1) begin
          ahead++;
          if (error_hz > ahead_max) ahead_max = error_hz;
        end
        if (t - start < offset_min) offset_min = t - start;
        if (t - start > offset_max) offset_max = t - start;
        if (t - start < 16 && t >= start - 1) begin
          early++;
          if (error_hz > early_max) early_max = error_hz;
        end else if (error_hz > late_max) begin
          late_max = error_hz;
        end
        if (limit_hz > 0.0 && error_hz > limit_hz) begin
          $display("NOTE burst at %0d after a gap of %0d: trigger s0+%0d, coarse CFO error %.0f Hz",
                   start, gap, t - start, error_hz);
        end
        break;
      end
    end
    arm = 1'b1;
    $display(
        "MEASURE cfo_after_station armed s0-%0d found %0d/%0d trigger offset %0d..%0d early %0d error max early %.0f later %.0f model %.0f Hz",
        arm_lead, found, rounds, offset_min, offset_max, early, early_max, late_max, model_max);
    if (arm_lead > 1) begin
      $display("MEASURE cfo_after_station armed s0-%0d before s0-1 %0d error max %.0f model %.0f Hz",
               arm_lead, ahead, ahead_max, model_ahead_max);
    end
    if (limit_hz > 0.0 && (found != rounds || 4 * early < rounds || early_max > limit_hz ||
                           late_max > limit_hz)) begin
      $display("ERROR coarse CFO after another station: %0d of %0d found, %0d early, error up to %.0f Hz",
               found, rounds, early, (early_max > late_max) ? early_max : late_max);
      errors++;
    end
  endtask

  // SIGNAL BEFORE THE STF
  typedef enum int {
    NOISE_LIKE,
    OFDM_LIKE,
    OWN_BURST
  } foreign_e;

  localparam int OFDM_N = 64;
  localparam int OFDM_CP = 16;
  localparam int OFDM_TONES = 26;  // used tones either side of DC
  localparam int TAIL_MAX = OFDM_N + OFDM_CP;

  real ofdm_re[OFDM_N+OFDM_CP], ofdm_im[OFDM_N+OFDM_CP];

  // one symbol of random 16-QAM with its prefix, unit mean power
  task automatic ofdm_symbol();
    real tone_re[OFDM_N], tone_im[OFDM_N];
    real levels[4] = '{-3.0, -1.0, 1.0, 3.0};
    real scale, angle;
    int  k;
    for (int bin = 0; bin < OFDM_N; bin++) begin
      tone_re[bin] = 0.0;
      tone_im[bin] = 0.0;
    end
    for (int used = 1; used <= OFDM_TONES; used++) begin
      tone_re[used] = levels[$urandom_range(0, 3)];
      tone_im[used] = levels[$urandom_range(0, 3)];
      tone_re[OFDM_N-used] = levels[$urandom_range(0, 3)];
      tone_im[OFDM_N-used] = levels[$urandom_range(0, 3)];
    end
    scale = 1.0 / $sqrt(20.0 * OFDM_TONES);
    for (int n = 0; n < OFDM_N + OFDM_CP; n++) begin
      k = (n + OFDM_N - OFDM_CP) % OFDM_N;
      ofdm_re[n] = 0.0;
      ofdm_im[n] = 0.0;
      for (int bin = 0; bin < OFDM_N; bin++) begin
        if (tone_re[bin] == 0.0 && tone_im[bin] == 0.0) continue;
        angle = 2.0 * PI * real'(bin * k) / real'(OFDM_N);
        ofdm_re[n] += scale * (tone_re[bin] * $cos(angle) - tone_im[bin] * $sin(angle));
        ofdm_im[n] += scale * (tone_re[bin] * $sin(angle) + tone_im[bin] * $cos(angle));
      end
    end
  endtask

  // A signal ends gap samples before an STF burst of 400 codes rms. It is another station's
  // noise-like or OFDM-like burst at level codes rms, or a burst of ours at the STF's level whose
  // transmitter stops inside a data symbol, and every chain sees it with its own phase. i_arm
  // rises at s0, and the end of the signal is drawn again until a float copy of the blocker and of
  // the second threshold rule puts the first sample above threshold before s0+16, so the trigger
  // pairs the STF with that signal. Against a station 12 dB above the STF the power term W
  // normally rejects such a trigger, and the burst qualifies on a later one.
  task automatic signal_before_stf(foreign_e kind, real level, int rounds, real limit_hz);
    real x_re[NUM_CHAINS], x_im[NUM_CHAINS];
    real phase[NUM_CHAINS], other_phase[NUM_CHAINS];
    real blocker_re[NUM_CHAINS], blocker_im[NUM_CHAINS];
    real region_re[NUM_CHAINS][TAIL_MAX+32], region_im[NUM_CHAINS][TAIL_MAX+32];
    real tail_re[TAIL_MAX], tail_im[TAIL_MAX];
    real amplitude, cfo, other_cfo, s_re, s_im, rot_re, rot_im, error_hz, model_error_hz;
    real blocked_re, blocked_im, c_sum_re, c_sum_im, p_now, p_old, error_max, model_max;
    longint start, t, m;
    int gap, symbols, tail_len, found, early, drawn, first_event, first_model, tries, first_k;
    int products[3];
    int narrowed;
    string label, mark;
    label = (kind == NOISE_LIKE) ? "noise" : ((kind == OFDM_LIKE) ? "ofdm" : "own");
    found = 0;
    early = 0;
    drawn = 0;
    error_max = 0.0;
    model_max = 0.0;
    products = r16_products;
    narrowed = r16_narrowed;
    noise_sigma = (kind == OWN_BURST) ? 8.0 * 1.5 / $sqrt(2.0) : 0.0;
    for (int round = 0; round < rounds; round++) begin
      arm = 1'b0;
      noise_samples(300);
      first_event = observed.size();
      first_model = modelled.size();
      amplitude = 8.0 * level;
      for (int c = 0; c < NUM_CHAINS; c++) begin
        other_phase[c] = 2.0 * PI * real'($urandom) / 4294967296.0;
        phase[c] = 2.0 * PI * real'($urandom) / 4294967296.0;
        blocker_re[c] = 0.0;
        blocker_im[c] = 0.0;
      end
      gap = round % 16;
      cfo = (real'($urandom_range(0, 400)) - 200.0) * 1.0e3 / 20.0e6;
      other_cfo = (real'($urandom_range(0, 400)) - 200.0) * 1.0e3 / 20.0e6;

      // body of the signal, with the float blocker alongside
      m = 0;
      if (kind == NOISE_LIKE) begin
        symbols = 0;
        tail_len = 32;
        repeat ($urandom_range(268, 568)) begin
          foreign_sample(amplitude * 0.7071 * gauss(), amplitude * 0.7071 * gauss(), m, other_cfo,
                         other_phase, blocker_re, blocker_im);
          m++;
        end
      end else begin
        symbols = (kind == OWN_BURST) ? $urandom_range(1, 2) : $urandom_range(3, 6);
        tail_len = $urandom_range(32, TAIL_MAX);
        if (kind == OWN_BURST) begin
          for (int n = 0; n < STF_LEN; n++) begin
            foreign_sample(amplitude * stf_re[n%16], amplitude * stf_im[n%16], m, other_cfo,
                           other_phase, blocker_re, blocker_im);
            m++;
          end
        end
        repeat (symbols) begin
          ofdm_symbol();
          for (int n = 0; n < OFDM_N + OFDM_CP; n++) begin
            foreign_sample(amplitude * ofdm_re[n], amplitude * ofdm_im[n], m, other_cfo,
                           other_phase, blocker_re, blocker_im);
            m++;
          end
        end
      end

      // ending of the signal that triggers early
      first_k = -1;
      tries = 0;
      while (first_k < 0) begin
        if (kind == NOISE_LIKE) begin
          for (int n = 0; n < tail_len; n++) begin
            tail_re[n] = amplitude * 0.7071 * gauss();
            tail_im[n] = amplitude * 0.7071 * gauss();
          end
        end else begin
          ofdm_symbol();
          for (int n = 0; n < tail_len; n++) begin
            tail_re[n] = amplitude * ofdm_re[n];
            tail_im[n] = amplitude * ofdm_im[n];
          end
        end
        for (int c = 0; c < NUM_CHAINS; c++) begin
          blocked_re = blocker_re[c];
          blocked_im = blocker_im[c];
          for (int n = 0; n < tail_len + gap + 16; n++) begin
            s_re = 0.0;
            s_im = 0.0;
            if (n < tail_len) begin
              rot_re = $cos(other_phase[c] + 2.0 * PI * other_cfo * real'(m + n));
              rot_im = $sin(other_phase[c] + 2.0 * PI * other_cfo * real'(m + n));
              s_re = tail_re[n] * rot_re - tail_im[n] * rot_im;
              s_im = tail_re[n] * rot_im + tail_im[n] * rot_re;
            end else if (n >= tail_len + gap) begin
              rot_re = $cos(phase[c] + 2.0 * PI * cfo * real'(n - tail_len - gap));
              rot_im = $sin(phase[c] + 2.0 * PI * cfo * real'(n - tail_len - gap));
              s_re = 8.0 * 400.0 * (stf_re[n-tail_len-gap] * rot_re - stf_im[n-tail_len-gap] * rot_im);
              s_im = 8.0 * 400.0 * (stf_re[n-tail_len-gap] * rot_im + stf_im[n-tail_len-gap] * rot_re);
            end
            region_re[c][n] = full_scale(s_re) / 16.0 - blocked_re / 8.0;
            region_im[c][n] = full_scale(s_im) / 16.0 - blocked_im / 8.0;
            blocked_re += region_re[c][n];
            blocked_im += region_im[c][n];
          end
        end
        for (int k = 0; k < 16 && first_k < 0; k++) begin
          c_sum_re = 0.0;
          c_sum_im = 0.0;
          p_now = 0.0;
          p_old = 0.0;
          for (int c = 0; c < NUM_CHAINS; c++) begin
            if (!cfg.chain_mask[c]) continue;
            for (int n = tail_len + gap + k - 15; n <= tail_len + gap + k; n++) begin
              c_sum_re += region_re[c][n] * region_re[c][n-16] + region_im[c][n] * region_im[c][n-16];
              c_sum_im += region_im[c][n] * region_re[c][n-16] - region_re[c][n] * region_im[c][n-16];
              p_now += region_re[c][n] ** 2 + region_im[c][n] ** 2;
              p_old += region_re[c][n-16] ** 2 + region_im[c][n-16] ** 2;
            end
          end
          if (4.0 * $sqrt(c_sum_re ** 2 + c_sum_im ** 2) > 1.1 * (p_now + p_old)) first_k = k;
        end
        tries++;
        if (tries == 300) break;
      end
      if (first_k >= 0) drawn++;
      for (int n = 0; n < tail_len + gap; n++) begin
        if (n < tail_len) begin
          foreign_sample(tail_re[n], tail_im[n], m, other_cfo, other_phase, blocker_re, blocker_im);
          m++;
        end else begin
          noise_samples(1);
        end
      end

      stf_after_signal(phase, cfo, 1'b1, noise_sigma, start);
      arm = 1'b0;
      noise_samples(100);
      idle();

      // coarse CFO of the qualified trigger, from the unit and from the model
      for (int k = first_model; k < modelled.size(); k++) begin
        t = modelled[k].n - DET_Q;
        if (t < start || t > start + 79) continue;
        model_error_hz = cfo_error(modelled[k].r16_re, modelled[k].r16_im, cfo * 20.0e6);
        if (model_error_hz > model_max) model_max = model_error_hz;
        if (verbose) begin
          mark = modelled[k].narrowed ? " narrowed" : "";
          $display("NOTE %s at %0d codes, gap %0d: model trigger s0+%0d A1 %0d products %0d%s error %.0f Hz",
                   label, int'(level), gap, t - start, modelled[k].above_first,
                   48 - 16 * modelled[k].source, mark, model_error_hz);
        end
        break;
      end
      for (int k = first_event; k < observed.size(); k++) begin
        if (observed[k].kind != EV_QUAL) continue;
        t = observed[k].n - DET_Q;
        if (t < start || t > start + 79) continue;
        error_hz = cfo_error(observed[k].r16_re, observed[k].r16_im, cfo * 20.0e6);
        found++;
        if (t - start < 16) early++;
        if (error_hz > error_max) error_max = error_hz;
        if (verbose || (limit_hz > 0.0 && error_hz > limit_hz)) begin
          $display("NOTE %s at %0d codes, burst at %0d after a gap of %0d: trigger s0+%0d, coarse CFO error %.0f Hz",
                   label, int'(level), start, gap, t - start, error_hz);
        end
        break;
      end
    end
    arm = 1'b1;
    $display("MEASURE cfo_after_%s %0d codes chains %0d found %0d/%0d drawn early %0d trigger before s0+16 %0d error max %.0f model %.0f Hz",
             label, int'(level), $countones(cfg.chain_mask), found, rounds, drawn, early,
             error_max, model_max);
    $display("MEASURE cfo_after_%s %0d codes chains %0d model R16 over 48, 32, 16 products %0d %0d %0d narrowed %0d",
             label, int'(level), $countones(cfg.chain_mask), r16_products[0] - products[0],
             r16_products[1] - products[1], r16_products[2] - products[2],
             r16_narrowed - narrowed);
    if (found != rounds || error_max > limit_hz) begin
      $display("ERROR coarse CFO after the %s signal of %0d codes: %0d of %0d found, error up to %.0f Hz",
               label, int'(level), found, rounds, error_max);
      errors++;
    end
  endtask

  function automatic real full_scale(real value);
    if (value > 16383.0) return 16383.0;
    if (value < -16384.0) return -16384.0;
    return value;
  endfunction

  // one sample of the signal before the STF, turned per chain, with the float blocker alongside
  task automatic foreign_sample(real value_re, real value_im, longint m, real other_cfo,
                                real other_phase[NUM_CHAINS], ref real blocker_re[NUM_CHAINS],
                                ref real blocker_im[NUM_CHAINS]);
    real x_re[NUM_CHAINS], x_im[NUM_CHAINS];
    real rot_re, rot_im, blocked_re, blocked_im;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      rot_re = $cos(other_phase[c] + 2.0 * PI * other_cfo * real'(m));
      rot_im = $sin(other_phase[c] + 2.0 * PI * other_cfo * real'(m));
      x_re[c] = full_scale(value_re * rot_re - value_im * rot_im + noise_sigma * gauss());
      x_im[c] = full_scale(value_re * rot_im + value_im * rot_re + noise_sigma * gauss());
      blocked_re = x_re[c] / 16.0 - blocker_re[c] / 8.0;
      blocked_im = x_im[c] / 16.0 - blocker_im[c] / 8.0;
      blocker_re[c] += blocked_re;
      blocker_im[c] += blocked_im;
    end
    drive_sample(x_re, x_im);
  endtask

  // A steady pair at +3.75 and -2.5 MHz, 300 codes each over noise of 4 codes rms, whose gain
  // falls by 6 dB with 16 blanked beats. i_arm rises 0 to 45 sample times before the step, so
  // the blank falls in every part of the stretch and leaves some parts unclean.
  task automatic tone_pair_gain_step();
    real x_re[NUM_CHAINS], x_im[NUM_CHAINS];
    real gain;
    int count_qual, count_trig, trials;
    count_qual = n_qual;
    count_trig = n_trig;
    trials = 0;
    noise_sigma = 8.0 * 4.0 / $sqrt(2.0);
    for (int lead = 0; lead <= 45; lead += 3) begin
      arm = 1'b0;
      noise_samples(300);
      for (int n = -200; n < 300; n++) begin
        gain = (n < 0) ? 1.0 : 0.5;
        blanking = (n >= 0) && (n < 16);
        for (int c = 0; c < NUM_CHAINS; c++) begin
          x_re[c] = gain * (8.0 * 300.0 * ($cos(2.0 * PI * 3.0 / 16.0 * n + c) +
                                           $cos(2.0 * PI * -2.0 / 16.0 * n + 2.0 * c + lead)) +
                            noise_sigma * gauss());
          x_im[c] = gain * (8.0 * 300.0 * ($sin(2.0 * PI * 3.0 / 16.0 * n + c) +
                                           $sin(2.0 * PI * -2.0 / 16.0 * n + 2.0 * c + lead)) +
                            noise_sigma * gauss());
        end
        if (n == -lead) arm = 1'b1;
        if (n == 60) arm = 1'b0;
        drive_sample(x_re, x_im);
      end
      blanking = 1'b0;
      trials++;
    end
    arm = 1'b1;
    noise_samples(GAP);
    idle();
    $display("MEASURE tone_pair_gain_step_triggers %0d qualified %0d of %0d", n_trig - count_trig,
             n_qual - count_qual, trials);
    if (n_qual != count_qual) begin
      $display("ERROR tone pair with a gain step qualified %0d times", n_qual - count_qual);
      errors++;
    end
  endtask

  // A tone of 495 codes at -264.65 kHz steps to 107 codes at -1.245035 MHz, over noise of 4
  // codes rms. i_arm rises 0 to 24 sample times after the step, so that the trigger falls at
  // each place of the stretch against the step, and the new tone starts at four phase jumps.
  task automatic deep_tone_step();
    real x_re[NUM_CHAINS], x_im[NUM_CHAINS];
    real old_phase, new_phase;
    int count_qual, count_trig;
    count_qual  = n_qual;
    count_trig  = n_trig;
    noise_sigma = 8.0 * 4.0 / $sqrt(2.0);
    for (int jump = 0; jump < 4; jump++) begin
      for (int delay = 0; delay <= 24; delay += 2) begin
        arm = 1'b0;
        noise_samples(100);
        for (int n = -500; n < 400; n++) begin
          for (int c = 0; c < NUM_CHAINS; c++) begin
            old_phase = 2.0 * PI * (-0.26465 / 20.0) * n + c;
            new_phase = 2.0 * PI * (-1.245035 / 20.0) * n + 0.5 * PI * jump + c;
            if (n < 0) begin
              x_re[c] = 8.0 * 495.0 * $cos(old_phase);
              x_im[c] = 8.0 * 495.0 * $sin(old_phase);
            end else begin
              x_re[c] = 8.0 * 107.0 * $cos(new_phase);
              x_im[c] = 8.0 * 107.0 * $sin(new_phase);
            end
            x_re[c] += noise_sigma * gauss();
            x_im[c] += noise_sigma * gauss();
          end
          if (n == delay) arm = 1'b1;
          if (n == delay + 60) arm = 1'b0;
          drive_sample(x_re, x_im);
        end
      end
    end
    arm = 1'b1;
    noise_samples(GAP);
    idle();
    $display("MEASURE deep_tone_step_triggers %0d qualified %0d of 52", n_trig - count_trig,
             n_qual - count_qual);
    if (n_qual != count_qual) begin
      $display("ERROR stepping tone qualified %0d times", n_qual - count_qual);
      errors++;
    end
  endtask

  // An STF of 10 periods and noise, 6 dB down with 16 blanked beats at step samples into it,
  // then the noise at the new gain.
  task automatic gain_step_burst(int step, real cfo_hz);
    real x_re[NUM_CHAINS], x_im[NUM_CHAINS];
    real phase[NUM_CHAINS];
    real gain, rot_re, rot_im;
    for (int c = 0; c < NUM_CHAINS; c++) phase[c] = 2.0 * PI * real'($urandom) / 4294967296.0;
    for (int n = 0; n < 160 + 200; n++) begin
      gain = (n < step) ? 1.0 : 0.5;
      blanking = (n >= step) && (n < step + 16);
      for (int c = 0; c < NUM_CHAINS; c++) begin
        rot_re = $cos(phase[c] + 2.0 * PI * cfo_hz / 20.0e6 * n);
        rot_im = $sin(phase[c] + 2.0 * PI * cfo_hz / 20.0e6 * n);
        if (n < 160) begin
          x_re[c] = SIGNAL_RMS * (stf_re[n%16] * rot_re - stf_im[n%16] * rot_im);
          x_im[c] = SIGNAL_RMS * (stf_re[n%16] * rot_im + stf_im[n%16] * rot_re);
        end else begin
          x_re[c] = SIGNAL_RMS * 0.7071 * gauss();
          x_im[c] = SIGNAL_RMS * 0.7071 * gauss();
        end
        x_re[c] = gain * (x_re[c] + noise_sigma * gauss());
        x_im[c] = gain * (x_im[c] + noise_sigma * gauss());
      end
      drive_sample(x_re, x_im);
    end
    blanking = 1'b0;
    noise_sigma = noise_sigma / 2.0;
    noise_samples(GAP);
    idle();
  endtask

  // An STF of 10 periods at 40 dB with an AGC step of 6 dB down at 26 to 34 samples into it,
  // blanked for 16 samples, so the step lies between the trigger and the end of its stretch.
  // The first trigger must qualify.
  task automatic gain_step_in_stf();
    longint start;
    int first_event, first_ok, found;
    found = 0;
    for (int step = 26; step <= 34; step += 2) begin
      noise_sigma = SIGNAL_RMS / $sqrt(2.0 * 10000.0);
      noise_samples(2000);
      first_event = observed.size();
      start = sidx;
      gain_step_burst(step, 0.0);
      first_ok = 0;
      for (int k = first_event; k < observed.size(); k++) begin
        if (observed[k].kind == EV_TRIG && observed[k].n >= start - 16) begin
          if (k + 1 < observed.size() && observed[k+1].kind == EV_QUAL) first_ok = 1;
          $display("MEASURE gain_step_in_stf step s0+%0d first trigger s0+%0d qualified %0d", step,
                   observed[k].n - start, first_ok);
          break;
        end
      end
      found += first_ok;
    end
    $display("MEASURE gain_step_in_stf first trigger qualified %0d of 5", found);
    if (found != 5) begin
      $display("ERROR gain step inside the stretch: first trigger qualified %0d of 5", found);
      errors++;
    end
  endtask

  // The gain step above at 30 to 42 samples into the STF, under a CFO within 200 kHz either way.
  // The blank can leave part 3 of the stretch with a zero older sample in every product, so
  // the burst must keep a coarse CFO from the parts that the plateau shows.
  task automatic gain_step_cfo(real limit_hz);
    real cfo_hz, error_hz, error_max, model_error_hz;
    longint start;
    int first_event, first_model, first_trig, found, total;
    found = 0;
    total = 0;
    error_max = 0.0;
    for (int step = 30; step <= 42; step += 4) begin
      repeat (GAIN_STEP_BURSTS) begin
        noise_sigma = SIGNAL_RMS / $sqrt(2.0 * 10000.0);
        noise_samples(2000);
        first_event = observed.size();
        first_model = modelled.size();
        start = sidx;
        cfo_hz = (real'($urandom_range(0, 400)) - 200.0) * 1.0e3;
        gain_step_burst(step, cfo_hz);
        total++;

        // first qualification whose trigger lies in the window of the burst
        first_trig = -1000;
        error_hz = -1.0;
        for (int k = first_event; k < observed.size(); k++) begin
          if (observed[k].kind == EV_TRIG && first_trig == -1000) first_trig = observed[k].n - start;
          if (observed[k].kind == EV_QUAL && observed[k].n - DET_Q >= start - 16 &&
              observed[k].n - DET_Q <= start + 79) begin
            error_hz = cfo_error(observed[k].r16_re, observed[k].r16_im, cfo_hz);
            break;
          end
        end
        model_error_hz = -1.0;
        for (int k = first_model; k < modelled.size(); k++) begin
          if (modelled[k].n - DET_Q >= start - 16 && modelled[k].n - DET_Q <= start + 79) begin
            model_error_hz = cfo_error(modelled[k].r16_re, modelled[k].r16_im, cfo_hz);
            break;
          end
        end
        $display(
            "MEASURE gain_step_cfo step s0+%0d cfo %.0f kHz first trigger s0+%0d error %.0f model %.0f Hz",
            step, cfo_hz / 1.0e3, first_trig, error_hz, model_error_hz);
        if (error_hz < 0.0) begin
          $display("ERROR gain step at s0+%0d with a CFO of %.0f kHz: no qualification", step,
                   cfo_hz / 1.0e3);
          errors++;
        end else begin
          found++;
          if (error_hz > error_max) error_max = error_hz;
          if (error_hz > limit_hz) begin
            $display("ERROR gain step at s0+%0d with a CFO of %.0f kHz: coarse CFO %.0f Hz off",
                     step, cfo_hz / 1.0e3, error_hz);
            errors++;
          end
        end
      end
    end
    $display("MEASURE gain_step_cfo qualified %0d of %0d error max %.0f Hz", found, total,
             error_max);
  endtask

  task automatic snr_run(real snr_db, int bursts, int min_found);
    int found, lost;
    noise_sigma = SIGNAL_RMS / $sqrt(2.0 * (10.0 ** (snr_db / 10.0)));
    above_min   = 1000;
    above_sum   = 0;
    offset_min  = 1000;
    offset_max  = -1000;
    end_err_min = 1000;
    end_err_max = -1000;
    noise_samples(2000);
    seen.delete();
    repeat (bursts) begin
      // CFO up to 200 kHz either way, in cycles per sample at 20 Msps
      burst(SIGNAL_RMS, (real'($urandom_range(0, 400)) - 200.0) / 20000.0);
      noise_samples(GAP);
    end
    idle();
    score_bursts(found, lost);
    $display("MEASURE detect_%0ddB %0d/%0d trigger_offset %0d..%0d stf_end_error %0d..%0d",
             int'(snr_db), found, found + lost, offset_min, offset_max, end_err_min, end_err_max);
    $display("MEASURE plateau_%0ddB A min %0d mean %.1f", int'(snr_db), above_min,
             real'(above_sum) / real'((found > 0) ? found : 1));
    if (found < min_found) begin
      $display("ERROR %0d dB: %0d of %0d bursts detected, at least %0d needed", int'(snr_db),
               found, found + lost, min_found);
      errors++;
    end
  endtask

  // COARSE CFO
  function automatic real cfo_error(longint r16_re, longint r16_im, real cfo_hz);
    real error_hz;
    error_hz = $atan2(real'(r16_im), real'(r16_re)) * 20.0e6 / (2.0 * PI * 16.0) - cfo_hz;
    while (error_hz >= 625.0e3) error_hz -= 1.25e6;
    while (error_hz < -625.0e3) error_hz += 1.25e6;
    return (error_hz < 0.0) ? -error_hz : error_hz;
  endfunction

  // The angle of R16 over 16 sample times gives the CFO, folded into +-625 kHz. A limit of
  // zero only measures.
  task automatic coarse_cfo_run(real snr_db, int bursts, real limit_hz);
    real cfo_hz[5] = '{0.0, 200.0e3, -200.0e3, 625.0e3, -625.0e3};
    real error_hz, error_sum, error_square, error_max;
    longint start;
    int found;
    foreach (cfo_hz[k]) begin
      noise_sigma = (snr_db > 90.0) ? 0.0 : SIGNAL_RMS / $sqrt(2.0 * (10.0 ** (snr_db / 10.0)));
      noise_samples(2000);
      seen.delete();
      burst_start.delete();
      repeat (bursts) begin
        burst(SIGNAL_RMS, cfo_hz[k] / 20.0e6);
        noise_samples(GAP);
      end
      idle();
      found = 0;
      error_sum = 0.0;
      error_square = 0.0;
      error_max = 0.0;
      while (burst_start.size() > 0) begin
        start = burst_start.pop_front();
        foreach (seen[e]) begin
          if (seen[e].kind == EV_QUAL && seen[e].n - DET_Q >= start - 16 &&
              seen[e].n - DET_Q <= start + 79) begin
            error_hz = $atan2(real'(seen[e].r16_im), real'(seen[e].r16_re)) * 20.0e6 /
                (2.0 * PI * 16.0) - cfo_hz[k];
            while (error_hz >= 625.0e3) error_hz -= 1.25e6;
            while (error_hz < -625.0e3) error_hz += 1.25e6;
            found++;
            error_sum += error_hz;
            error_square += error_hz * error_hz;
            if (error_hz > error_max) error_max = error_hz;
            if (-error_hz > error_max) error_max = -error_hz;
            break;
          end
        end
      end
      if (found == 0) found = -1;
      $display(
          "MEASURE coarse_cfo_%0ddB cfo %0d kHz qualified %0d/%0d error mean %.0f rms %.0f max %.0f Hz",
          int'(snr_db), int'(cfo_hz[k] / 1.0e3), found, bursts, error_sum / found,
          $sqrt(error_square / found), error_max);
      if (limit_hz > 0.0 && (found != bursts || error_max > limit_hz)) begin
        $display("ERROR coarse CFO at %0d kHz: %0d of %0d qualified, error up to %.0f Hz",
                 int'(cfo_hz[k] / 1.0e3), found, bursts, error_max);
        errors++;
      end
    end
  endtask

  // Bursts at high SNR keep the coarse CFO of the plateau rule. The coherence test must narrow
  // no source there, and the error limit holds today's largest error with margin.
  task automatic high_snr_cfo(real snr_db, int bursts);
    int products[3];
    int narrowed;
    products = r16_products;
    narrowed = r16_narrowed;
    coarse_cfo_run(snr_db, bursts, HIGH_SNR_CFO_LIMIT);
    $display("MEASURE coarse_cfo_%0ddB model R16 over 48, 32, 16 products %0d %0d %0d narrowed %0d",
             int'(snr_db), r16_products[0] - products[0], r16_products[1] - products[1],
             r16_products[2] - products[2], r16_narrowed - narrowed);
    if (r16_narrowed != narrowed) begin
      $display("ERROR coarse CFO at %0d dB: the coherence test narrowed %0d sources", int'(snr_db),
               r16_narrowed - narrowed);
      errors++;
    end
  endtask

  // SEQUENCE
  initial begin
    int count_qual;
    int count_trig;
    int fa_samples;
    int bursts_6db;
    int cfo_bursts;
    int station_rounds;
    int signal_rounds;
    int high_snr_bursts;
    real station_level[3] = '{400.0, 798.0, 1592.0};  // 0, +6 and +12 dB over the STF
    real high_snr[2] = '{30.0, 35.0};
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    verbose = $test$plusargs("verbose");
    if (!$value$plusargs("fa_samples=%d", fa_samples)) fa_samples = 200000;
    if (!$value$plusargs("bursts_6db=%d", bursts_6db)) bursts_6db = 100;
    if (!$value$plusargs("cfo_bursts=%d", cfo_bursts)) cfo_bursts = 40;
    if (!$value$plusargs("station_rounds=%d", station_rounds)) station_rounds = STATION_ROUNDS;
    if (!$value$plusargs("signal_rounds=%d", signal_rounds)) signal_rounds = SIGNAL_ROUNDS;
    if (!$value$plusargs("high_snr_bursts=%d", high_snr_bursts)) high_snr_bursts = HIGH_SNR_BURSTS;
    void'($urandom(seed));
    make_stf();
    cfg = '0;
    cfg.fft_log2 = 4'd6;
    cfg.cp = 8'd16;
    cfg.chain_mask = MAX_CHAINS'((1 << NUM_CHAINS) - 1);
    cfg.stf_reps = 5'(STF_REPS);
    cfg.det_thresh = 8'(THRESH);
    cfg.det_plateau = 8'(PLATEAU);
    cfg.det_cw = 8'(CW_WEIGHT);
    cs_vld <= 1'b0;
    cs <= '0;
    arm = 1'b1;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      pc[c] = 0;
      floor_m[c] = (64'sd1 <<< 35) - 1;
      idle_m[c] = (64'sd1 <<< 35) - 1;
      settle_m[c] = 320;
      for (int k = 0; k < 16; k++) begin
        hist_re[c].push_back(0);
        hist_im[c].push_back(0);
      end
      offset_re[c] = 0;
      offset_im[c] = 0;
    end
    for (int k = 0; k < 16; k++) begin
      cs_hist_re.push_back(0);
      cs_hist_im.push_back(0);
      p_hist.push_back(0);
    end
    c_re  = 0;
    c_im  = 0;
    state = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // detection at several SNRs
    snr_run(30.0, 10, 10);
    snr_run(10.0, 20, 20);
    snr_run(6.0, bursts_6db, (bursts_6db * 99 + 99) / 100);
    coarse_cfo_run(100.0, 4, 1.0e3);
    coarse_cfo_run(6.0, cfo_bursts, 0.0);

    // disarmed: a burst must not trigger
    noise_sigma = SIGNAL_RMS / $sqrt(2.0 * 100.0);
    noise_samples(1000);
    arm = 1'b0;
    count_qual = n_trig;
    burst(SIGNAL_RMS, 0.0);
    noise_samples(GAP);
    idle();
    if (n_trig != count_qual) begin
      $display("ERROR trigger while disarmed");
      errors++;
    end
    arm = 1'b1;

    // reset during a qualification, then a burst after the floors have settled again
    noise_samples(1000);
    count_qual = n_qual;
    count_trig = n_trig;
    burst(SIGNAL_RMS, 0.0, 40);
    noise_samples(2000);
    burst(SIGNAL_RMS, 0.0);
    noise_samples(GAP);
    idle();
    $display("MEASURE after_reset_triggers %0d qualified %0d", n_trig - count_trig,
             n_qual - count_qual);
    if (n_trig - count_trig < 2 || n_qual - count_qual != 1) begin
      $display("ERROR reset in mid-traffic: %0d triggers, %0d qualified", n_trig - count_trig,
               n_qual - count_qual);
      errors++;
    end

    // CW interferer: triggers are rejected and rearm at once
    count_qual = n_qual;
    measure_rearm = 1'b1;
    cw_samples(20000, SIGNAL_RMS, 0.0731);
    measure_rearm = 1'b0;
    noise_samples(GAP);
    idle();
    $display("MEASURE cw_triggers %0d rejects %0d qualified %0d rearm_max %0d", n_trig, n_rej,
             n_qual - count_qual, rearm_max);
    if (n_qual != count_qual) begin
      $display("ERROR CW qualified");
      errors++;
    end
    if (n_rej == 0 || rearm_max > REARM_MAX) begin
      $display("ERROR CW rejects %0d, rearm %0d", n_rej, rearm_max);
      errors++;
    end

    // arm rising at every clock of a sample time, under a CW that stays above threshold
    // The arm edges fall on the negative clock edge, and each round is 273 clocks long, so the
    // rise moves one clock against the sample times per round.
    count_trig = n_trig;
    fork
      begin
        @(negedge clk) arm = 1'b0;
        repeat (8) begin
          repeat (241) @(posedge clk);
          @(negedge clk) arm = 1'b1;
          repeat (32) @(posedge clk);
          @(negedge clk) arm = 1'b0;
        end
      end
    join_none
    cw_samples(8 * 69, SIGNAL_RMS, 0.0731);
    noise_samples(GAP);
    idle();
    arm = 1'b1;
    $display("MEASURE arm_edge_triggers %0d of 8", n_trig - count_trig);
    if (n_trig - count_trig != 8) begin
      $display("ERROR arm edges gave %0d triggers", n_trig - count_trig);
      errors++;
    end

    // clipped bursts are rejected
    count_qual = n_qual;
    count_trig = n_trig;
    noise_samples(2000);
    repeat (5) begin
      // every STF period drives a component past the clipping level at any carrier phase
      burst(18000.0, 0.0);
      noise_samples(GAP);
    end
    idle();
    $display("MEASURE clipped_bursts_triggered %0d qualified %0d of 5", n_trig - count_trig,
             n_qual - count_qual);
    if (n_qual != count_qual || n_trig - count_trig < 5) begin
      $display("ERROR clipped burst qualified");
      errors++;
    end

    // tones at the edge of the rule
    weak_cw_sweep();
    hopping_cw();
    stepping_cw();
    tone_with_dc();
    tone_pair();
    tone_pair_even_hops();
    tone_pair_both_hop();
    tone_pair_gain_step();
    deep_tone_step();
    burst_after_burst(40, 36, 96, 6);
    burst_after_burst(20, 40, 120, 6);
    cfo_after_station(station_rounds, 0, STATION_CFO_LIMIT);
    cfo_after_station(station_rounds, 28, 0.0);
    gain_step_in_stf();
    offset_steps();
    tone_under_burst();
    begin
      int found, lost;
      cfg.det_cw  = 8'hFF;
      noise_sigma = SIGNAL_RMS / $sqrt(2.0 * (10.0 ** 0.6));
      noise_samples(2000);
      seen.delete();
      burst_start.delete();
      repeat (20) begin
        burst(SIGNAL_RMS, (real'($urandom_range(0, 400)) - 200.0) / 20000.0);
        noise_samples(GAP);
      end
      idle();
      score_bursts(found, lost);
      $display("MEASURE detect_6dB_cw_weight_max %0d/%0d", found, found + lost);
      cfg.det_cw = 8'(CW_WEIGHT);
    end

    // false alarms on noise, CW and clipped noise
    count_qual  = n_qual;
    noise_sigma = SIGNAL_RMS / $sqrt(2.0 * 100.0);
    noise_samples(fa_samples);
    for (int c = 0; c < NUM_CHAINS; c++) begin
      $display("MEASURE floor_over_mean_chain%0d %.2f", c,
               real'(floor_m[c]) / (32.0 * noise_sigma * noise_sigma));
    end
    cw_samples(fa_samples / 10, SIGNAL_RMS, 0.0377);
    noise_sigma = 9000.0;
    noise_samples(fa_samples / 10);
    idle();
    $display("MEASURE false_qualified %0d in %0d samples (noise, CW, clipped)",
             n_qual - count_qual, fa_samples + fa_samples / 5);
    if (n_qual != count_qual) begin
      $display("ERROR false detection");
      errors++;
    end

    // signals that end just before an STF, and bursts at high SNR
    foreach (station_level[k]) begin
      signal_before_stf(NOISE_LIKE, station_level[k], signal_rounds, STATION_CFO_LIMIT);
      signal_before_stf(OFDM_LIKE, station_level[k], signal_rounds, STATION_CFO_LIMIT);
    end
    signal_before_stf(OWN_BURST, 400.0, 2 * signal_rounds, STATION_CFO_LIMIT);
    if (NUM_CHAINS > 1) begin
      cfg.chain_mask = MAX_CHAINS'(1);
      signal_before_stf(OWN_BURST, 400.0, 2 * signal_rounds, STATION_CFO_LIMIT);
      cfg.chain_mask = MAX_CHAINS'((1 << NUM_CHAINS) - 1);
    end
    foreach (high_snr[k]) high_snr_cfo(high_snr[k], high_snr_bursts);
    gain_step_cfo(STATION_CFO_LIMIT);

    $display("MEASURE events trig %0d qual %0d rej %0d stf_end %0d", n_trig, n_qual, n_rej, n_end);
    $display("MEASURE model R16 over 48, 32, 16 products %0d %0d %0d, narrowed by coherence %0d, parts left out for a blank %0d",
             r16_products[0], r16_products[1], r16_products[2], r16_narrowed, blanked_parts);
    if (expected.size() != 0) begin
      $display("ERROR %0d model events never seen", expected.size());
      errors++;
    end
    if (errors == 0) $display("RESULT PASS det events match the model");
    else $display("RESULT FAIL det %0d errors", errors);
    $finish;
  end

endmodule
