// Constellation constants, axis metrics and the hard decision shared by demap and eq.
package fgr_demap_pkg;
  import fgr_pkg::*;

  // FORMATS
  localparam int X_W = SAMPLE_W;  // Q2.13 input
  localparam int X_F = 13;
  localparam int L_W = X_W + 2;  // axis metrics, Q2.13 with headroom
  localparam int AMP_W = 16;  // a in u1.15
  localparam int AXIS_BITS = 4;

  typedef logic signed [L_W-1:0] metric_t;

  // CONSTELLATION CONSTANTS
  function automatic real norm_of(fgr_mod_e mod);
    case (mod)
      MOD_BPSK: return 1.0;
      MOD_QPSK: return 2.0;
      MOD_QAM16: return 10.0;
      MOD_QAM64: return 42.0;
      MOD_QAM256: return 170.0;
      default: return 170.0;
    endcase
  endfunction

  function automatic int axis_bits(fgr_mod_e mod);
    case (mod)
      MOD_BPSK, MOD_QPSK: return 1;
      MOD_QAM16:          return 2;
      MOD_QAM64:          return 3;
      MOD_QAM256:         return 4;
      default:            return 4;
    endcase
  endfunction

  // round(v * 2^frac / sqrt(norm)) for a modulation
  function automatic int scaled(fgr_mod_e mod, real value, int frac);
    return int'($floor(value * (2.0 ** real'(frac)) / $sqrt(norm_of(mod)) + 0.5));
  endfunction

  typedef logic [4:0][AXIS_BITS-1:0][X_W-1:0] threshold_table_t;
  typedef logic [4:0][(1<<AXIS_BITS)-1:0][X_W-1:0] level_table_t;
  typedef logic [4:0][AMP_W-1:0] amp_table_t;

  function automatic threshold_table_t threshold_table();
    threshold_table_t values;
    values = '0;
    for (int m = 0; m < 5; m++) begin
      for (int k = 0; k < AXIS_BITS; k++) begin
        values[m][k] = X_W'(unsigned'(scaled(fgr_mod_e'(m), 2.0 ** real'(k), X_F)));
      end
    end
    return values;
  endfunction

  function automatic level_table_t level_table();
    level_table_t values;
    values = '0;
    for (int m = 0; m < 5; m++) begin
      for (int i = 0; i < (1 << AXIS_BITS); i++) begin
        values[m][i] = X_W'(unsigned'(scaled(fgr_mod_e'(m), real'(2 * i + 1), X_F)));
      end
    end
    return values;
  endfunction

  function automatic amp_table_t amp_table();
    amp_table_t values;
    for (int m = 0; m < 5; m++) begin
      values[m] = AMP_W'(unsigned'(scaled(fgr_mod_e'(m), 1.0, 15)));
    end
    return values;
  endfunction

  localparam threshold_table_t THRESHOLD = threshold_table();  // 2^k a
  localparam level_table_t LEVEL = level_table();  // (2i+1) a
  localparam amp_table_t AMP = amp_table();  // a

  // AXIS METRICS
  function automatic metric_t magnitude(metric_t value);
    return value[L_W-1] ? -value : value;
  endfunction

  function automatic metric_t [AXIS_BITS-1:0] axis_metrics(logic signed [X_W-1:0] x, int bits,
                                                           int mod);
    metric_t [AXIS_BITS-1:0] metrics;
    metrics = '0;
    metrics[0] = metric_t'(x);
    for (int j = 1; j < AXIS_BITS; j++) begin
      if (j == 1 && bits > 1) begin
        metrics[1] = $signed(L_W'(THRESHOLD[mod][bits-1])) - magnitude(metric_t'(x));
      end else if (j < bits) begin
        metrics[j] = magnitude(metrics[j-1]) - $signed(L_W'(THRESHOLD[mod][bits-j]));
      end
    end
    return metrics;
  endfunction

  // Hard decision per axis from the metric signs, then the Gray index back to binary
  function automatic logic signed [X_W:0] sliced(metric_t [AXIS_BITS-1:0] metrics, int bits,
                                                 int mod);
    logic [AXIS_BITS-1:0] gray;
    logic [AXIS_BITS-1:0] index;
    logic signed [X_W:0] level;
    gray = '0;
    for (int j = 1; j < AXIS_BITS; j++) begin
      if (j < bits) begin
        gray[bits-1-j] = metrics[j] < 0;
      end
    end
    index[AXIS_BITS-1] = gray[AXIS_BITS-1];
    for (int i = AXIS_BITS - 2; i >= 0; i--) begin
      index[i] = index[i+1] ^ gray[i];
    end
    level = $signed({1'b0, LEVEL[mod][index]});
    return metrics[0][L_W-1] ? -level : level;
  endfunction

endpackage
