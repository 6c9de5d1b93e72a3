// Demapper test: bit-exact LLRs and EVM from the documented formulas, and LLR signs against sent bits.
module tb_demap
  import fgr_pkg::*;
#(
    parameter int NUM_CHAINS   = 4,
    parameter int FFT_LOG2_MAX = 9
);

  localparam int BURSTS = 400;
  localparam int LATENCY = 3;

  logic i_clk = 1'b0;
  always #5 i_clk = !i_clk;

  logic                    rst_n;
  logic                    dt_vld;
  fgr_dtone_t              dt;
  logic                    llr_vld;
  fgr_llr_t                llr;
  logic                    evm_vld;
  logic       [SLOT_W-1:0] evm_slot;
  logic       [      15:0] evm;

  fgr_demap u_dut (
      .i_clk     (i_clk),
      .i_rst_n   (rst_n),
      .i_dt_vld  (dt_vld),
      .i_dt      (dt),
      .o_llr_vld (llr_vld),
      .o_llr     (llr),
      .o_evm_vld (evm_vld),
      .o_evm_slot(evm_slot),
      .o_evm     (evm)
  );

  // CONSTELLATION
  function automatic real norm_of(int mod);
    case (mod)
      0: return 1.0;
      1: return 2.0;
      2: return 10.0;
      3: return 42.0;
      default: return 170.0;
    endcase
  endfunction

  function automatic int axis_bits(int mod);
    return (mod <= 1) ? 1 : mod;
  endfunction

  function automatic longint rnd(real value);
    return longint'($floor(value + 0.5));
  endfunction

  // MODEL OF THE DOCUMENTED FORMULAS
  function automatic void axis_model(input longint x, input int mod, output longint metric[4]);
    real    a;
    int     b;
    longint t [4];
    a = 1.0 / $sqrt(norm_of(mod));
    b = axis_bits(mod);
    for (int k = 0; k < 4; k++) t[k] = rnd((2.0 ** k) * 8192.0 * a);
    for (int j = 0; j < 4; j++) metric[j] = 0;
    metric[0] = x;
    if (b > 1) metric[1] = t[b-1] - ((x < 0) ? -x : x);
    for (int j = 2; j < b; j++) begin
      metric[j] = ((metric[j-1] < 0) ? -metric[j-1] : metric[j-1]) - t[b-j];
    end
  endfunction

  function automatic longint slice_model(longint metric[4], int mod);
    int     b;
    int     gray;
    int     index;
    longint level;
    b = axis_bits(mod);
    gray = 0;
    for (int j = 1; j < b; j++) gray = (gray << 1) | int'(metric[j] < 0);
    index = 0;
    for (int i = b - 2; i >= 0; i--)
    index = index | ((((index >> (i + 1)) ^ (gray >> i)) & 1) << i);
    level = rnd(real'(2 * index + 1) * 8192.0 / $sqrt(norm_of(mod)));
    return (metric[0] < 0) ? -level : level;
  endfunction

  typedef struct {
    longint llr[8];
    int     tone;
    bit     last;
    int     idx;
    int     slot;
  } beat_t;

  function automatic beat_t beat_model(longint xr, longint xi, longint scale, int mod,
                                       output longint power);
    beat_t  e;
    longint mr     [4];
    longint mi     [4];
    longint metric [8];
    longint weight;
    longint amp;
    longint er;
    longint ei;
    int     b;
    axis_model(xr, mod, mr);
    axis_model(xi, mod, mi);
    b = axis_bits(mod);
    for (int j = 0; j < 8; j++) metric[j] = 0;
    for (int j = 0; j < b; j++) begin
      metric[j] = mr[j];
      if (mod != 0) metric[b+j] = mi[j];
    end
    amp = rnd(32768.0 / $sqrt(norm_of(mod)));
    weight = (scale * amp + (1 << 14)) >>> 15;
    for (int j = 0; j < 8; j++) begin
      longint v;
      v = (metric[j] * weight + (64'sd1 <<< 20)) >>> 21;
      e.llr[j] = (v > 31) ? 31 : (v < -31) ? -31 : v;
    end
    er = xr - slice_model(mr, mod);
    ei = (mod == 0) ? xi : xi - slice_model(mi, mod);
    power = (er * er + ei * ei) >>> 10;
    if (power > (1 << 20) - 1) power = (1 << 20) - 1;
    return e;
  endfunction

  // SCOREBOARD
  beat_t expected    [$];
  int    sent_cycle  [$];
  int    bits_sent   [$];
  int    evm_expected[$];
  int    evm_slots   [$];
  int    cycle;
  int    end_cycle;  // clock in which the last burst's last tone was driven
  int    errors;
  int    beats;
  int    sign_checks;
  int    latency_max;

  always @(posedge i_clk) cycle <= cycle + 1;

  always @(posedge i_clk) begin
    if (rst_n && llr_vld) begin
      beat_t e;
      int    sent_bits;
      beats++;
      if (expected.size() == 0) begin
        errors++;
        $display("demap: beat with no tone");
      end else begin
        e = expected.pop_front();
        sent_bits = bits_sent.pop_front();
        if (cycle - sent_cycle[0] > latency_max) latency_max = cycle - sent_cycle[0];
        void'(sent_cycle.pop_front());
        if (32'(llr.tone) != e.tone || llr.last != e.last || 32'(llr.tag.idx) != e.idx
            || 32'(llr.tag.slot) != e.slot) begin
          errors++;
          $display("demap: beat fields differ");
        end
        for (int j = 0; j < 8; j++) begin
          if (longint'($signed(llr.llr[j])) != e.llr[j]) begin
            errors++;
            if (errors < 10) begin
              $display("demap: tone %0d llr %0d got %0d expected %0d", e.tone, j,
                       $signed(llr.llr[j]), e.llr[j]);
            end
          end
          // sent bit j is 0 when sent_bits has bit j clear; -1 marks a noisy tone
          if (sent_bits >= 0 && j < 8 && e.llr[j] != 0 && ((sent_bits >> 8) > j)) begin
            sign_checks++;
            if ((llr.llr[j][LLR_W-1] == 1'b1) != (((sent_bits >> j) & 1) == 1)) begin
              errors++;
              if (errors < 10) $display("demap: tone %0d bit %0d has the wrong sign", e.tone, j);
            end
          end
        end
      end
    end
    if (rst_n && evm_vld) begin
      if (evm_expected.size() == 0) begin
        errors++;
        $display("demap: EVM with no burst");
      end else begin
        if (32'(evm) != evm_expected[0] || 32'(evm_slot) != evm_slots[0]) begin
          errors++;
          $display("demap: EVM got %0d slot %0d expected %0d slot %0d", evm, evm_slot,
                   evm_expected[0], evm_slots[0]);
        end
        void'(evm_expected.pop_front());
        void'(evm_slots.pop_front());
      end
    end
  end

  // STIMULUS
  real evm_db_sum;
  int  evm_db_count;

  task automatic send_burst(int slot, bit clean, bit clipped);
    int     mod;
    int     n_sym;
    int     b;
    longint scale;
    real    a;
    real    sigma;
    longint acc;
    longint count;
    mod = $urandom_range(4);
    n_sym = $urandom_range(1, 4);
    b = axis_bits(mod);
    a = 1.0 / $sqrt(norm_of(mod));
    scale = $urandom_range(128, 65535);
    sigma = clean ? 0.15 * a : a * real'($urandom_range(5, 60)) / 100.0;
    acc = 0;
    count = 0;
    for (int s = 0; s < n_sym; s++) begin
      int tones;
      tones = $urandom_range(1, 40);
      for (int t = 0; t < tones; t++) begin
        int     bits;
        int     gi;
        int     gq;
        int     mi;
        int     mq;
        real    xr;
        real    xi;
        beat_t  e;
        longint power;
        longint lr;
        longint li;
        bits = $urandom & ((1 << bits_per_tone(fgr_mod_e'(mod))) - 1);
        // transmitter: sign bit then Gray index per axis, I bits first
        gi   = 0;
        gq   = 0;
        for (int j = 1; j < b; j++) gi = (gi << 1) | ((bits >> j) & 1);
        mi = 0;
        for (int i = b - 2; i >= 0; i--) mi = mi | ((((mi >> (i + 1)) ^ (gi >> i)) & 1) << i);
        xr = (((bits & 1) != 0) ? -1.0 : 1.0) * real'(2 * mi + 1) * a;
        xi = 0.0;
        if (mod != 0) begin
          for (int j = 1; j < b; j++) gq = (gq << 1) | ((bits >> (b + j)) & 1);
          mq = 0;
          for (int i = b - 2; i >= 0; i--) mq = mq | ((((mq >> (i + 1)) ^ (gq >> i)) & 1) << i);
          xi = ((((bits >> b) & 1) != 0) ? -1.0 : 1.0) * real'(2 * mq + 1) * a;
        end
        // noise: a uniform draw with the wanted deviation per axis
        xr += sigma * 1.7320508 * (2.0 * real'($urandom_range(10000)) / 10000.0 - 1.0);
        xi += sigma * 1.7320508 * (2.0 * real'($urandom_range(10000)) / 10000.0 - 1.0);
        lr = rnd(xr * 8192.0);
        li = rnd(xi * 8192.0);

        // clipped input: every sample at full scale, so the tone power and the EVM saturate
        if (clipped) begin
          lr = ($urandom_range(1) != 0) ? 32767 : -32768;
          li = ($urandom_range(1) != 0) ? 32767 : -32768;
        end
        if (lr > 32767) lr = 32767;
        if (lr < -32768) lr = -32768;
        if (li > 32767) li = 32767;
        if (li < -32768) li = -32768;
        // burst ends at least 18 clocks apart, the EVM divider's interval
        if (s == n_sym - 1 && t == tones - 1) begin
          while (cycle - end_cycle < 18) begin
            @(posedge i_clk);
            #1;
          end
          end_cycle = cycle;
        end
        dt_vld = 1'b1;
        dt = '0;
        dt.tag.slot = SLOT_W'(slot);
        dt.tag.idx = NSYM_W'(s);
        dt.tag.last = s == n_sym - 1;
        dt.mod = fgr_mod_e'(mod);
        dt.tone = TONE_W'($urandom_range(511));
        dt.last = t == tones - 1;
        dt.scale = SCALE_W'(scale);
        dt.x.re = SAMPLE_W'(lr);
        dt.x.im = SAMPLE_W'(li);
        e = beat_model(lr, li, scale, mod, power);
        e.tone = int'(dt.tone);
        e.last = dt.last;
        e.idx = s;
        e.slot = slot;
        expected.push_back(e);
        sent_cycle.push_back(cycle);
        // the sign check needs a clean tone: noise below a quarter of the spacing
        bits_sent.push_back(clean ? (bits | (bits_per_tone(fgr_mod_e'(mod)) << 8)) : -1);
        acc += power;
        count++;
        @(posedge i_clk);
        #1;
        dt_vld = 1'b0;
        if ($urandom_range(5) == 0) begin
          @(posedge i_clk);
          #1;
        end
      end
    end
    evm_expected.push_back((acc / count > 65535) ? 65535 : int'(acc / count));
    evm_slots.push_back(slot);
    if (!clean && acc / count < 65535 && acc > 0) begin
      evm_db_sum += 10.0 * $log10(
          real'(acc) / real'(count) / 65536.0
      ) - 10.0 * $log10(
          2.0 * sigma * sigma
      );
      evm_db_count++;
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    cycle = 0;
    end_cycle = -100;
    errors = 0;
    beats = 0;
    sign_checks = 0;
    latency_max = 0;
    evm_db_sum = 0.0;
    evm_db_count = 0;
    rst_n = 1'b0;
    dt_vld = 1'b0;
    dt = '0;
    repeat (3) @(posedge i_clk);
    #1;
    rst_n = 1'b1;
    for (int burst = 0; burst < BURSTS; burst++) begin
      bit clipped;
      clipped = burst % 50 == 20;
      send_burst(burst % 2, burst % 3 == 0 && !clipped, clipped);
      if (burst % 100 == 50) begin
        // reset with LLRs and the EVM in flight, then a tone in the first clock after it
        rst_n = 1'b0;
        @(posedge i_clk);
        #1;
        rst_n = 1'b1;
        expected.delete();
        sent_cycle.delete();
        bits_sent.delete();
        evm_expected.delete();
        evm_slots.delete();
      end else begin
        repeat ($urandom_range(0, 3)) @(posedge i_clk);
        #1;
      end
    end
    repeat (40) @(posedge i_clk);
    if (expected.size() != 0 || evm_expected.size() != 0) begin
      errors++;
      $display("demap: %0d beats and %0d EVM values missing", expected.size(), evm_expected.size());
    end
    $display("MEASURE demap_latency %0d clocks", latency_max);
    $display("MEASURE demap_sign_checks %0d", sign_checks);
    if (evm_db_count > 0) begin
      $display("MEASURE demap_evm_vs_noise_db %0.2f mean over %0d bursts",
               evm_db_sum / evm_db_count, evm_db_count);
    end
    if (errors == 0 && beats > 5000 && sign_checks > 5000 && latency_max <= 8) begin
      $display("RESULT PASS %0d beats bit-exact", beats);
    end else begin
      $display("RESULT FAIL %0d errors in %0d beats", errors, beats);
    end
    $finish;
  end

endmodule
