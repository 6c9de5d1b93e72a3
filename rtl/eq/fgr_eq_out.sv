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
    input  logic                           i_walk_over,
    output logic       [    FIFO_AW:0]     o_count,
    output logic                           o_busy,
    output logic                           o_rot_busy,
    output logic                           o_pil_vld,
    output fgr_pil_t                       o_pil,
    output logic                           o_dt_vld,
    output fgr_dtone_t                     o_dt,
    output logic                           o_lms_vld,
    output fgr_cplx_t                      o_lms_y,
    output fgr_mod_e                       o_lms_mod,
    output logic                           o_lms_pilot,
    output logic                           o_lms_pent,
    output logic       [  ENTRY_W-1:0]     o_lms_entry,
    output fgr_uv_e                        o_lms_pilot_value,
    output logic                           o_lms_hi,
    output logic                           o_lms_end,
    output logic       [     TURN_W-1:0]   o_lms_turn
);

  // FORMATS
  typedef struct packed {
    logic               pil_send;
    logic [ENTRY_W-1:0] entry;
    fgr_sched_t         sc;
    logic [SLOT_W-1:0]  slot;
  } octl_t;

  octl_t d6;

  assign d6 = '{pil_send: i_pil_send, entry: i_entry, sc: i_sc, slot: i_slot};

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
  fgr_uv_e                ser_pilot_value;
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
      ser_tone = hi_ctl_r.sc.mirror;
    end else if (ser_lo_use) begin
      ser_vld = 1'b1;
    end else if (ser_hi_use) begin
      ser_vld = 1'b1;
      ser_hi = 1'b1;
      ser_x = i_x_hi;
      ser_scale = i_scale[31:16];
      ser_tone = d6.sc.mirror;
    end
    ser_pil = ser_hi ? (ser_ctl.sc.kind_hi == TONE_PILOT) : (ser_ctl.sc.kind_lo == TONE_PILOT);
    ser_pilot_value = ser_hi ? ser_ctl.sc.pilot_hi : ser_ctl.sc.pilot_lo;
  end

  // Data tones are queued, and so are pilots when the symbol updates W, because the update
  // needs their error.
  logic ser_to_pilot;
  logic ser_to_buffer;
  logic ser_end;

  assign ser_to_pilot = ser_vld && ser_pil && ser_ctl.pil_send;
  assign ser_to_buffer = ser_vld && (!ser_pil || i_lms_on);

  // Pilots and data tones reach the update in separate streams, so each marks the last tone
  // of the entry that it carries.
  always_comb begin
    if (ser_pil) begin
      ser_end = ser_hi || !(ser_ctl.sc.kind == ENT_PAIR && ser_ctl.sc.kind_hi == TONE_PILOT);
    end else begin
      ser_end = ser_hi || !(ser_ctl.sc.kind == ENT_PAIR && ser_ctl.sc.kind_hi != TONE_NULL);
    end
  end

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
      o_pil.z <= unit_mul(ser_x, unit_conj(ser_pilot_value));
    end
  end

  // OUTPUT QUEUE
  // Outputs wait here until the symbol's pilot phase is known. The queue is a RAM, so its read
  // data is registered before the phase ramp. Data tones use the lower half and the pilots of
  // an updating symbol the upper half, each at most N words. The pilots are rotated only after
  // the walk has ended and every data tone has left, because the last data tone sets the
  // latency and their errors are needed only by the update.
  typedef struct packed {
    logic [TONE_W-1:0]  tone;
    logic [SCALE_W-1:0] scale;
    logic               last;
    logic               pilot;
    logic               pent;  // tone of a pilot entry
    logic [ENTRY_W-1:0] entry;
    fgr_uv_e            pilot_value;
    logic               hi;
    logic               entry_end;
    fgr_cplx_t          x;
  } dbuf_t;

  localparam int HALF_AW = FIFO_AW - 1;

  logic [HALF_AW-1:0] dat_wr_r;
  logic [HALF_AW-1:0] dat_rd_r;
  logic [HALF_AW:0]   dat_count_r;
  logic [HALF_AW-1:0] pil_wr_r;
  logic [HALF_AW-1:0] pil_rd_r;
  logic [HALF_AW:0]   pil_count_r;
  logic [  FIFO_AW:0] fifo_count;
  logic               fifo_push;
  logic               fifo_pop;
  logic               dat_push;
  logic               pil_push;
  logic               dat_pop;
  logic               pil_pop;
  logic [FIFO_AW-1:0] fifo_wr_addr;
  logic [FIFO_AW-1:0] fifo_rd_addr;
  dbuf_t              fifo_in;
  dbuf_t              fifo_rdata;
  dbuf_t              fifo_unused;
  logic               ser_dat_last;

  assign ser_dat_last = (ser_ctl.entry == i_last_entry) && (ser_hi == i_last_hi);
  assign fifo_in = '{
          tone: ser_tone,
          scale: ser_scale,
          last: ser_dat_last && !ser_pil,
          pilot: ser_pil,
          pent: 32'(ser_ctl.entry) < 32'(i_sc_pilots),
          entry: ser_ctl.entry,
          pilot_value: ser_pilot_value,
          hi: ser_hi,
          entry_end: ser_end,
          x: ser_x
      };
  assign fifo_push = ser_to_buffer;
  assign dat_push = fifo_push && !ser_pil;
  assign pil_push = fifo_push && ser_pil;
  assign dat_pop = i_pc_got && (dat_count_r != '0);
  assign pil_pop = i_pc_got && (dat_count_r == '0) && (pil_count_r != '0) && i_walk_over &&
      !hi_pend_r && !i_vld;
  assign fifo_pop = dat_pop || pil_pop;
  assign fifo_wr_addr = pil_push ? {1'b1, pil_wr_r} : {1'b0, dat_wr_r};
  assign fifo_rd_addr = dat_pop ? {1'b0, dat_rd_r} : {1'b1, pil_rd_r};
  assign fifo_count = (FIFO_AW + 1)'(dat_count_r) + (FIFO_AW + 1)'(pil_count_r);

  fgr_ram_2p #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH($bits(dbuf_t))
  ) u_queue (
      .i_clk    (i_clk),
      .i_a_en   (i_rst_n && fifo_push),
      .i_a_we   (1'b1),
      .i_a_addr (fifo_wr_addr),
      .i_a_wdata(fifo_in),
      .o_a_rdata(fifo_unused),
      .i_b_en   (i_rst_n && fifo_pop),
      .i_b_we   (1'b0),
      .i_b_addr (fifo_rd_addr),
      .i_b_wdata('0),
      .o_b_rdata(fifo_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dat_wr_r <= '0;
      dat_rd_r <= '0;
      dat_count_r <= '0;
      pil_wr_r <= '0;
      pil_rd_r <= '0;
      pil_count_r <= '0;
    end else begin
      dat_wr_r <= dat_wr_r + HALF_AW'(dat_push);
      dat_rd_r <= dat_rd_r + HALF_AW'(dat_pop);
      dat_count_r <= dat_count_r + (HALF_AW + 1)'(dat_push) - (HALF_AW + 1)'(dat_pop);
      pil_wr_r <= pil_wr_r + HALF_AW'(pil_push);
      pil_rd_r <= pil_rd_r + HALF_AW'(pil_pop);
      pil_count_r <= pil_count_r + (HALF_AW + 1)'(pil_push) - (HALF_AW + 1)'(pil_pop);
    end
  end

  logic  q1_vld;
  logic  f0_vld;
  dbuf_t f0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q1_vld <= 1'b0;
      f0_vld <= 1'b0;
      f0 <= '0;
    end else begin
      q1_vld <= fifo_pop;
      f0_vld <= q1_vld;
      f0 <= fifo_rdata;
    end
  end

  // PHASE RAMP
  logic                   f1_vld;
  dbuf_t                  f1;
  logic signed [    25:0] f1_slope_k;
  logic signed [TONE_W:0] out_ks;

  assign out_ks = (f0.tone <= TONE_W'(i_n_tones >> 1)) ?
      signed'({1'b0, f0.tone}) : signed'({1'b0, f0.tone}) - signed'(i_n_tones);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      f1_vld <= 1'b0;
      f1 <= '0;
      f1_slope_k <= '0;
    end else begin
      f1_vld <= f0_vld;
      f1 <= f0;
      f1_slope_k <= 26'(i_pc.slope) * 26'(out_ks);
    end
  end

  // ROTATION
  // Each output turns back by its phase, rounded to 1024 steps per turn, with a phasor from the
  // quarter-wave table. The LMS error turns by the same phase rounded to 128 steps.
  typedef struct packed {
    fgr_tag_t            sym;
    logic [TONE_W-1:0]   tone;
    logic [SCALE_W-1:0]  scale;
    logic                last;
    logic                pilot;
    logic                pent;
    logic [ENTRY_W-1:0]  entry;
    fgr_uv_e             pilot_value;
    logic                hi;
    logic                entry_end;
    logic [TURN_W-1:0]   turn;
  } rtag_t;

  logic signed [ANGLE_W-1:0]        out_phase;
  logic        [ANGLE_W-1:0]        out_round;
  logic        [PHASOR_STEPS_W-1:0] out_index;
  logic        [TURN_W-1:0]         out_turn;

  assign out_phase = i_pc.phase + ANGLE_W'(f1_slope_k >>> 4);
  assign out_round = ANGLE_W'(out_phase) + ANGLE_W'(32);
  assign out_index = out_round[ANGLE_W-1-:PHASOR_STEPS_W];
  assign out_turn = TURN_W'(ANGLE_W'(out_phase + ANGLE_W'(256)) >> (ANGLE_W - TURN_W));

  logic      r2_vld;
  rtag_t     r2_tag;
  fgr_cplx_t r2_x;
  phasor_t   r2_p;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r2_vld <= 1'b0;
      r2_tag <= '0;
      r2_x <= '0;
      r2_p <= '0;
    end else begin
      r2_vld <= f1_vld;
      r2_tag <= '{
          sym: i_head,
          tone: f1.tone,
          scale: f1.scale,
          last: f1.last,
          pilot: f1.pilot,
          pent: f1.pent,
          entry: f1.entry,
          pilot_value: f1.pilot_value,
          hi: f1.hi,
          entry_end: f1.entry_end,
          turn: out_turn
      };
      r2_x <= f1.x;
      r2_p <= phasor_of(out_index);
    end
  end

  // y = x conj(p) by three multiplies, C (x.re + x.im), x.im (C - S) and x.re (C + S)
  logic                      r3_vld;
  rtag_t                     r3_tag;
  logic signed [       15:0] r3_re;
  logic signed [       15:0] r3_im;
  logic signed [       16:0] r3_xsum;
  logic signed [PHASOR_W-1:0] r3_cos;
  logic signed [PHASOR_W:0]   r3_cdiff;
  logic signed [PHASOR_W:0]   r3_csum;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r3_vld <= 1'b0;
      r3_tag <= '0;
      r3_re <= '0;
      r3_im <= '0;
      r3_xsum <= '0;
      r3_cos <= '0;
      r3_cdiff <= '0;
      r3_csum <= '0;
    end else begin
      r3_vld <= r2_vld;
      r3_tag <= r2_tag;
      r3_re <= r2_x.re;
      r3_im <= r2_x.im;
      r3_xsum <= 17'(r2_x.re) + 17'(r2_x.im);
      r3_cos <= r2_p.cos;
      r3_cdiff <= (PHASOR_W + 1)'(r2_p.cos) - (PHASOR_W + 1)'(r2_p.sin);
      r3_csum <= (PHASOR_W + 1)'(r2_p.cos) + (PHASOR_W + 1)'(r2_p.sin);
    end
  end

  localparam int RP_W = 34;

  logic                  r4_vld;
  rtag_t                 r4_tag;
  logic signed [RP_W-1:0] r4_first;
  logic signed [RP_W-1:0] r4_second;
  logic signed [RP_W-1:0] r4_third;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r4_vld <= 1'b0;
      r4_tag <= '0;
      r4_first <= '0;
      r4_second <= '0;
      r4_third <= '0;
    end else begin
      r4_vld <= r3_vld;
      r4_tag <= r3_tag;
      r4_first <= RP_W'(r3_cos * r3_xsum);
      r4_second <= RP_W'(r3_im * r3_cdiff);
      r4_third <= RP_W'(r3_re * r3_csum);
    end
  end

  function automatic logic signed [15:0] round_sat16(logic signed [RP_W-1:0] first,
                                                     logic signed [RP_W-1:0] second);
    logic signed [RP_W:0] value;
    value = ((RP_W + 1)'(first) - (RP_W + 1)'(second) + (RP_W + 1)'(8192)) >>> 14;
    if (value > 32767) begin
      return 16'sd32767;
    end else if (value < -32768) begin
      return -16'sd32768;
    end
    return 16'(value);
  endfunction

  logic      rot_vld;
  rtag_t     rot_tag;
  fgr_cplx_t rot_y;

  assign rot_vld = r4_vld;
  assign rot_tag = r4_tag;
  assign rot_y   = '{re: round_sat16(r4_first, r4_second), im: round_sat16(r4_first, r4_third)};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_dt_vld <= 1'b0;
      o_dt <= '0;
    end else begin
      o_dt_vld <= rot_vld && !rot_tag.pilot;
      o_dt.tag <= rot_tag.sym;
      o_dt.mod <= i_mod[rot_tag.sym.slot];
      o_dt.tone <= rot_tag.tone;
      o_dt.last <= rot_tag.last;
      o_dt.scale <= rot_tag.scale;
      o_dt.x <= rot_y;
    end
  end

  // LMS OUTPUT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_lms_vld <= 1'b0;
      o_lms_y <= '0;
      o_lms_mod <= MOD_BPSK;
      o_lms_pilot <= 1'b0;
      o_lms_pent <= 1'b0;
      o_lms_entry <= '0;
      o_lms_pilot_value <= UV_P1;
      o_lms_hi <= 1'b0;
      o_lms_end <= 1'b0;
      o_lms_turn <= '0;
    end else begin
      o_lms_vld <= rot_vld && i_lms_on;
      o_lms_y <= rot_y;
      o_lms_mod <= i_mod[rot_tag.sym.slot];
      o_lms_pilot <= rot_tag.pilot;
      o_lms_pent <= rot_tag.pent;
      o_lms_entry <= rot_tag.entry;
      o_lms_pilot_value <= rot_tag.pilot_value;
      o_lms_hi <= rot_tag.hi;
      o_lms_end <= rot_tag.entry_end;
      o_lms_turn <= rot_tag.turn;
    end
  end

  logic unused_ok;
  assign unused_ok = ^{ser_ctl, out_round, fifo_unused};

  assign o_count = fifo_count;
  assign o_busy  = hi_pend_r || (fifo_count != '0) || q1_vld || f0_vld || f1_vld;
  assign o_rot_busy = r2_vld || r3_vld || r4_vld || o_lms_vld;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (32'(dat_count_r) <= FIFO_DEPTH / 2) && (32'(pil_count_r) <= FIFO_DEPTH / 2))
  else $error("fgr_eq_out: output queue overflow");

  a_queue_ports :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (fifo_push && fifo_pop) |-> fifo_wr_addr != fifo_rd_addr)
  else $error("fgr_eq_out: queue word read in the clock it is written");

  a_dt_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dt_vld |-> !$isunknown(o_dt))
  else $error("fgr_eq_out: unknown data tone");
`endif

endmodule
