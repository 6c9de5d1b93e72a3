// Output side of the data pass, from entry results to pilot outputs and rotated data tones.
module fgr_eq_out
  import fgr_pkg::*;
  import fgr_eq_pkg::*;
#(
    parameter  int FIFO_DEPTH = 32,
    localparam int FIFO_AW    = $clog2(FIFO_DEPTH)
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic       [       TONE_W:0]   i_n_tones,
    input  logic       [    ENTRY_W:0]     i_sc_pilots,
    input  logic       [  ENTRY_W-1:0]     i_last_entry,
    input  logic                           i_last_hi,
    input  logic                           i_start,
    input  logic                           i_lms_on,
    input  logic                           i_vld,
    input  logic                           i_pil_pass,
    input  logic                           i_pil_send,
    input  logic       [  ENTRY_W-1:0]     i_entry,
    input  fgr_sched_t                     i_sc,
    input  logic       [   SLOT_W-1:0]     i_slot,
    input  fgr_cplx_t                      i_x_lo,
    input  fgr_cplx_t                      i_x_hi,
    input  logic       [2*SCALE_W-1:0]     i_scale,
    input  fgr_tag_t                       i_head,
    input  fgr_mod_e   [          1:0]     i_mod,
    input  logic                           i_pc_got,
    input  fgr_pcorr_t                     i_pc,
    output logic       [   TONE_W-1:0]     o_tm_addr,
    input  fgr_tmap_t                      i_tm,
    output logic       [    FIFO_AW:0]     o_count,
    output logic                           o_busy,
    output logic                           o_pil_vld,
    output fgr_pil_t                       o_pil,
    output logic                           o_dt_vld,
    output fgr_dtone_t                     o_dt,
    output logic                           o_lms_vld,
    output fgr_cplx_t                      o_lms_y,
    output fgr_mod_e                       o_lms_mod,
    output logic                           o_lms_pilot,
    output fgr_uv_e                        o_lms_pilot_value,
    output logic                           o_lms_hi,
    output logic                           o_lms_end,
    output logic       [     TURN_W-1:0]   o_lms_turn
);

  // FORMATS
  localparam int ROT_W = 18;
  localparam int ROT_TAG_W = $bits(fgr_tag_t) + TONE_W + SCALE_W + 6 + TURN_W;

  typedef struct packed {
    logic               pil_pass;
    logic               pil_send;
    logic [ENTRY_W-1:0] entry;
    fgr_sched_t         sc;
    logic [SLOT_W-1:0]  slot;
  } octl_t;

  octl_t d6;

  assign d6 = '{pil_pass: i_pil_pass, pil_send: i_pil_send, entry: i_entry, sc: i_sc, slot: i_slot};

  // SERIALIZER
  logic                   hi_pend_r;
  octl_t                  hi_ctl_r;
  fgr_cplx_t              hi_x_r;
  logic      [      15:0] hi_scale_r;

  logic                   ser_vld;
  logic                   ser_hi;
  logic                   ser_pil;
  octl_t                  ser_ctl;
  fgr_cplx_t              ser_x;
  logic      [      15:0] ser_scale;
  logic      [TONE_W-1:0] ser_tone;
  logic                   ser_lo_use;
  logic                   ser_hi_use;

  assign ser_lo_use = i_vld && (d6.sc.kind_lo != TONE_NULL);
  assign ser_hi_use = i_vld && (d6.sc.kind == ENT_PAIR) && (d6.sc.kind_hi != TONE_NULL);

  always_comb begin
    ser_vld = 1'b0;
    ser_hi = 1'b0;
    ser_ctl = d6;
    ser_x = i_x_lo;
    ser_scale = i_scale[15:0];
    ser_tone = d6.sc.k;
    if (hi_pend_r) begin
      ser_vld = 1'b1;
      ser_hi = 1'b1;
      ser_ctl = hi_ctl_r;
      ser_x = hi_x_r;
      ser_scale = hi_scale_r;
      ser_tone = TONE_W'(i_n_tones - (TONE_W + 1)'(hi_ctl_r.sc.k));
    end else if (ser_lo_use) begin
      ser_vld = 1'b1;
    end else if (ser_hi_use) begin
      ser_vld = 1'b1;
      ser_hi = 1'b1;
      ser_x = i_x_hi;
      ser_scale = i_scale[31:16];
      ser_tone = TONE_W'(i_n_tones - (TONE_W + 1)'(d6.sc.k));
    end
    ser_pil = ser_hi ? (ser_ctl.sc.kind_hi == TONE_PILOT) : (ser_ctl.sc.kind_lo == TONE_PILOT);
  end

  // A pilot pass sends pilots only. The data pass buffers data tones, and also pilots when the
  // symbol updates W, because the update needs their error.
  logic ser_to_pilot;
  logic ser_to_buffer;
  logic ser_end;

  assign ser_to_pilot = ser_vld && ser_pil && ser_ctl.pil_send;
  assign ser_to_buffer = ser_vld && !ser_ctl.pil_pass && (!ser_pil || i_lms_on);
  assign ser_end = ser_hi || !(ser_ctl.sc.kind == ENT_PAIR && ser_ctl.sc.kind_hi != TONE_NULL);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hi_pend_r <= 1'b0;
      hi_ctl_r <= '0;
      hi_x_r <= '0;
      hi_scale_r <= '0;
    end else begin
      hi_pend_r <= !hi_pend_r && ser_lo_use && ser_hi_use;
      hi_ctl_r <= d6;
      hi_x_r <= i_x_hi;
      hi_scale_r <= i_scale[31:16];
    end
  end

  // PILOT OUTPUT
  logic pil_first_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pil_first_r <= 1'b0;
    end else if (i_start) begin
      pil_first_r <= 1'b1;
    end else if (ser_to_pilot) begin
      pil_first_r <= 1'b0;
    end
  end
  logic ser_pil_last;

  assign o_tm_addr = ser_tone;
  assign ser_pil_last = (32'(ser_ctl.entry) + 1 == 32'(i_sc_pilots)) &&
      (ser_hi || !(ser_ctl.sc.kind == ENT_PAIR && ser_ctl.sc.kind_hi == TONE_PILOT));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_pil_vld <= 1'b0;
      o_pil <= '0;
    end else begin
      o_pil_vld <= ser_to_pilot;
      o_pil.slot <= ser_ctl.slot;
      o_pil.tone <= ser_tone;
      o_pil.first <= pil_first_r;
      o_pil.last <= ser_pil_last;
      o_pil.z <= unit_mul(ser_x, unit_conj(i_tm.pilot));
    end
  end

  // DATA BUFFER
  // Data outputs wait here until the symbol's pilot phase is known.
  typedef struct packed {
    logic [TONE_W-1:0]  tone;
    logic [SCALE_W-1:0] scale;
    logic               last;
    logic               pilot;
    fgr_uv_e            pilot_value;
    logic               hi;
    logic               entry_end;
    fgr_cplx_t          x;
  } dbuf_t;

  dbuf_t               fifo_r       [FIFO_DEPTH];
  logic  [FIFO_AW-1:0] fifo_wr_r;
  logic  [FIFO_AW-1:0] fifo_rd_r;
  logic  [  FIFO_AW:0] fifo_count_r;
  logic                fifo_push;
  logic                fifo_pop;
  dbuf_t               fifo_in;
  dbuf_t               fifo_out;
  logic                ser_dat_last;

  assign ser_dat_last = (ser_ctl.entry == i_last_entry) && (ser_hi == i_last_hi);
  assign fifo_in = '{
          tone: ser_tone,
          scale: ser_scale,
          last: ser_dat_last && !ser_pil,
          pilot: ser_pil,
          pilot_value: i_tm.pilot,
          hi: ser_hi,
          entry_end: ser_end,
          x: ser_x
      };
  assign fifo_push = ser_to_buffer;
  assign fifo_pop = i_pc_got && (fifo_count_r != '0);
  assign fifo_out = fifo_r[fifo_rd_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fifo_wr_r <= '0;
      fifo_rd_r <= '0;
      fifo_count_r <= '0;
      for (int i = 0; i < FIFO_DEPTH; i++) begin
        fifo_r[i] <= '0;
      end
    end else begin
      if (fifo_push) begin
        fifo_r[fifo_wr_r] <= fifo_in;
      end
      fifo_wr_r <= fifo_wr_r + FIFO_AW'(fifo_push);
      fifo_rd_r <= fifo_rd_r + FIFO_AW'(fifo_pop);
      fifo_count_r <= fifo_count_r + (FIFO_AW + 1)'(fifo_push) - (FIFO_AW + 1)'(fifo_pop);
    end
  end

  // PHASE RAMP
  logic                   f1_vld;
  dbuf_t                  f1;
  logic signed [    25:0] f1_slope_k;
  logic signed [TONE_W:0] out_ks;

  assign out_ks = (fifo_out.tone <= TONE_W'(i_n_tones >> 1)) ?
      signed'({1'b0, fifo_out.tone}) : signed'({1'b0, fifo_out.tone}) - signed'(i_n_tones);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      f1_vld <= 1'b0;
      f1 <= '0;
      f1_slope_k <= '0;
    end else begin
      f1_vld <= fifo_pop;
      f1 <= fifo_out;
      f1_slope_k <= 26'(i_pc.slope) * 26'(out_ks);
    end
  end

  // ROTATION
  logic                        rot_vld;
  logic signed [    ROT_W-1:0] rot_x;
  logic signed [    ROT_W-1:0] rot_y;
  logic signed [  ANGLE_W-1:0] rot_z_unused;
  logic        [ROT_TAG_W-1:0] rot_in_tag;
  logic        [ROT_TAG_W-1:0] rot_tag;
  fgr_tag_t                    rot_sym;
  logic        [   TONE_W-1:0] rot_tone;
  logic        [  SCALE_W-1:0] rot_scale;
  logic                        rot_last;
  logic                        rot_pilot;
  fgr_uv_e                     rot_pilot_value;
  logic                        rot_hi;
  logic                        rot_end;
  logic        [   TURN_W-1:0] rot_turn;
  logic signed [  ANGLE_W-1:0] out_phase;
  logic signed [  ANGLE_W-1:0] rot_angle;
  logic        [   TURN_W-1:0] out_turn;

  // The LMS error turns back by the output's phase, rounded to 128 steps per turn.
  assign out_phase = i_pc.phase + ANGLE_W'(f1_slope_k >>> 4);
  assign rot_angle = -out_phase;
  assign out_turn = TURN_W'(ANGLE_W'(out_phase + ANGLE_W'(256)) >> (ANGLE_W - TURN_W));
  assign rot_in_tag = {
    i_head,
    f1.tone,
    f1.scale,
    f1.last,
    f1.pilot,
    f1.pilot_value,
    f1.hi,
    f1.entry_end,
    out_turn
  };
  assign {rot_sym, rot_tone, rot_scale, rot_last, rot_pilot, rot_pilot_value, rot_hi, rot_end,
          rot_turn} = rot_tag;

  fgr_cordic #(
      .DATA_W (ROT_W),
      .ANGLE_W(ANGLE_W),
      .ITER   (14),
      .TAG_W  (ROT_TAG_W)
  ) u_rot (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_vld   (f1_vld),
      .i_vector(1'b0),
      .i_x     (ROT_W'(f1.x.re)),
      .i_y     (ROT_W'(f1.x.im)),
      .i_z     (rot_angle),
      .i_tag   (rot_in_tag),
      .o_vld   (rot_vld),
      .o_x     (rot_x),
      .o_y     (rot_y),
      .o_z     (rot_z_unused),
      .o_tag   (rot_tag)
  );

  function automatic logic signed [15:0] sat16_rot(logic signed [ROT_W-1:0] value);
    if (value > 32767) begin
      return 16'sd32767;
    end else if (value < -32768) begin
      return -16'sd32768;
    end
    return 16'(value);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_dt_vld <= 1'b0;
      o_dt <= '0;
    end else begin
      o_dt_vld <= rot_vld && !rot_pilot;
      o_dt.tag <= rot_sym;
      o_dt.mod <= i_mod[rot_sym.slot];
      o_dt.tone <= rot_tone;
      o_dt.last <= rot_last;
      o_dt.scale <= rot_scale;
      o_dt.x <= '{re: sat16_rot(rot_x), im: sat16_rot(rot_y)};
    end
  end

  // LMS OUTPUT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_lms_vld <= 1'b0;
      o_lms_y <= '0;
      o_lms_mod <= MOD_BPSK;
      o_lms_pilot <= 1'b0;
      o_lms_pilot_value <= UV_P1;
      o_lms_hi <= 1'b0;
      o_lms_end <= 1'b0;
      o_lms_turn <= '0;
    end else begin
      o_lms_vld <= rot_vld && i_lms_on;
      o_lms_y <= '{re: sat16_rot(rot_x), im: sat16_rot(rot_y)};
      o_lms_mod <= i_mod[rot_sym.slot];
      o_lms_pilot <= rot_pilot;
      o_lms_pilot_value <= rot_pilot_value;
      o_lms_hi <= rot_hi;
      o_lms_end <= rot_end;
      o_lms_turn <= rot_turn;
    end
  end

  logic unused_ok;
  assign unused_ok = ^{rot_z_unused, ser_ctl, i_tm};

  assign o_count = fifo_count_r;
  assign o_busy  = hi_pend_r || (fifo_count_r != '0) || f1_vld;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_fifo_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(fifo_count_r) <= FIFO_DEPTH)
  else $error("fgr_eq_out: data buffer overflow");

  a_dt_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dt_vld |-> !$isunknown(o_dt))
  else $error("fgr_eq_out: unknown data tone");
`endif

endmodule
