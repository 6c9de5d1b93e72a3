// Turn table and fixed-point helpers of the equalizer's image rotation and LMS update.
package fgr_eq_pkg;
  import fgr_pkg::*;

  // FORMATS
  localparam int TURN_W = 7;   // 128 steps per turn
  localparam int TRIG_W = 9;   // cosine and sine, 128 = 1.0
  localparam int ERR_W = 8;    // rounded error before its turn
  localparam int GRAD_W = 9;   // turned error, within -182..182
  localparam int OBS_W = 8;    // observation top bits
  localparam int STEP_W = 18;  // scaled update before the sum
  localparam int W_BOUND = 32767;

  typedef logic signed [TRIG_W-1:0] trig_t;

  typedef struct packed {
    trig_t cos;
    trig_t sin;
  } turn_t;

  typedef struct packed {
    logic signed [GRAD_W-1:0] re;
    logic signed [GRAD_W-1:0] im;
  } grad_t;

  // DATA-PASS CONTROL, one tone-buffer read
  typedef struct packed {
    logic               vld;
    logic               pil_send;  // pilots of this read go to pilot
    logic               first;
    logic               last;
    logic [CHAIN_W-1:0] chain;
    logic [ENTRY_W-1:0] entry;
    fgr_sched_t         sc;
    fgr_tag_t           tag;
  } dctl_t;

  // QUARTER-WAVE TABLE
  // round(128 * sin(2 pi i / 128)) for i = 0 to 32
  function automatic trig_t quarter_sin(logic [5:0] index);
    case (index)
      6'd0: return 9'sd0;
      6'd1: return 9'sd6;
      6'd2: return 9'sd13;
      6'd3: return 9'sd19;
      6'd4: return 9'sd25;
      6'd5: return 9'sd31;
      6'd6: return 9'sd37;
      6'd7: return 9'sd43;
      6'd8: return 9'sd49;
      6'd9: return 9'sd55;
      6'd10: return 9'sd60;
      6'd11: return 9'sd66;
      6'd12: return 9'sd71;
      6'd13: return 9'sd76;
      6'd14: return 9'sd81;
      6'd15: return 9'sd86;
      6'd16: return 9'sd91;
      6'd17: return 9'sd95;
      6'd18: return 9'sd99;
      6'd19: return 9'sd103;
      6'd20: return 9'sd106;
      6'd21: return 9'sd110;
      6'd22: return 9'sd113;
      6'd23: return 9'sd116;
      6'd24: return 9'sd118;
      6'd25: return 9'sd121;
      6'd26: return 9'sd122;
      6'd27: return 9'sd124;
      6'd28: return 9'sd126;
      6'd29: return 9'sd127;
      6'd30: return 9'sd127;
      default: return 9'sd128;
    endcase
  endfunction

  function automatic turn_t turn_of(logic [TURN_W-1:0] index);
    logic [4:0] r;
    trig_t near;
    trig_t far;
    r = index[4:0];
    near = quarter_sin({1'b0, r});
    far = quarter_sin(6'd32 - {1'b0, r});
    case (index[6:5])
      2'd0: return '{cos: far, sin: near};
      2'd1: return '{cos: -near, sin: far};
      2'd2: return '{cos: -far, sin: -near};
      default: return '{cos: near, sin: -far};
    endcase
  endfunction

  // PHASOR TABLE
  // round(2^14 sin(2 pi i / 1024)) for i = 0 to 255, formed at elaboration
  localparam int PHASOR_STEPS_W = 10;  // 1024 steps per turn
  localparam int PHASOR_W = 16;  // cosine and sine, 16384 = 1.0

  typedef logic [PHASOR_W-2:0] phasor_table_t[256];

  typedef struct packed {
    logic signed [PHASOR_W-1:0] cos;
    logic signed [PHASOR_W-1:0] sin;
  } phasor_t;

  function automatic phasor_table_t phasor_table();
    phasor_table_t table_out;
    for (int i = 0; i < 256; i++) begin
      table_out[i] = (PHASOR_W - 1)'($rtoi($floor(16384.0 * $sin(6.283185307179586 * i / 1024.0)
                                                  + 0.5)));
    end
    return table_out;
  endfunction

  localparam phasor_table_t PHASOR_SIN = phasor_table();

  function automatic phasor_t phasor_of(logic [PHASOR_STEPS_W-1:0] index);
    logic [7:0] r;
    logic signed [PHASOR_W-1:0] near;
    logic signed [PHASOR_W-1:0] far;
    r = index[7:0];
    // Only the quarter point needs entry 256, so it is a constant and the table stays at 256
    // words, which keeps its ROM under the flow's memory limit.
    near = PHASOR_W'(PHASOR_SIN[r]);
    far = (r == '0) ? PHASOR_W'(16384) : PHASOR_W'(PHASOR_SIN[8'(9'd256 - {1'b0, r})]);
    case (index[9:8])
      2'd0: return '{cos: far, sin: near};
      2'd1: return '{cos: -near, sin: far};
      2'd2: return '{cos: -far, sin: -near};
      default: return '{cos: near, sin: -far};
    endcase
  endfunction

  // ROUNDING
  // rnd(x, 7) of a turned product sum
  function automatic logic signed [24:0] round7(logic signed [25:0] value);
    return 25'((value + 26'sd64) >>> 7);
  endfunction

  function automatic logic signed [15:0] sat16_wide(logic signed [24:0] value);
    if (value > 25'sd32767) begin
      return 16'sd32767;
    end else if (value < -25'sd32768) begin
      return -16'sd32768;
    end
    return 16'(value);
  endfunction

endpackage
