// Per-burst LS weights of the training symbols with the image rotation between them.
module fgr_est_weight
  import fgr_pkg::*;
  import fgr_est_pkg::*;
(
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic                                    i_load,
    input  logic        [  SLOT_W-1:0]              i_load_slot,
    input  logic signed [   NCO_W-1:0]              i_nco_inc,
    input  logic                                    i_start,
    input  logic                                    i_frozen,
    input  logic        [  SLOT_W-1:0]              i_slot,
    input  logic        [NTRAIN_W-1:0]              i_ntrain,
    input  logic        [         3:0]              i_fft_log2,
    input  logic        [    CP_W-1:0]              i_cp,
    input  logic        [        15:0]              i_limit,
    output logic                                    o_ready,
    output logic                                    o_img_off,
    output logic signed [         3:0][ANGLE_W-1:0] o_a,
    output logic signed [         3:0][ANGLE_W-1:0] o_b,
    output logic        [         3:0][ GAIN_W-1:0] o_gain,
    output logic        [    GQ_W-1:0]              o_gq,
    output wdiv_req_t                               o_div,
    input  logic                                    i_div_take,
    input  wdiv_rsp_t                               i_div
);

  localparam int UNIT = 16384;
  localparam int V_W = 18;
  localparam int D_W = 20;
  localparam int MULT_W = 10;  // N + cp
  localparam int WTAG_W = 6;

  typedef enum logic [2:0] {
    WS_IDLE,
    WS_STEP,
    WS_ANGLE,
    WS_ROT,
    WS_COND,
    WS_VEC,
    WS_DIV,
    WS_DONE
  } wstate_e;

  // SLOT INCREMENTS
  logic signed [      1:0][NCO_W-1:0] inc_r;
  logic                               restart;
  logic signed [NCO_W-1:0]            inc_now;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inc_r <= '0;
    end else if (i_load) begin
      inc_r[i_load_slot] <= i_nco_inc;
    end
  end

  // A load of the burst's own slot before its first tone starts the weights again.
  assign restart = i_start || (i_load && (i_load_slot == i_slot) && !i_frozen);
  assign inc_now = (i_load && (i_load_slot == i_slot)) ? i_nco_inc : inc_r[i_slot];

  // STATE
  wstate_e                                 state_r;
  logic                                    gen_r;  // tags the results of the current start
  logic        [         5:0]              flight_r;  // CORDIC and divider results still due
  logic signed [   NCO_W-1:0]              inc_b_r;
  logic        [  MULT_W-1:0]              mult_r;
  logic        [   NCO_W-1:0]              step_r;
  logic        [         3:0]              count_r;
  logic        [         4:0]              issue_r;
  logic        [         4:0]              pending_r;
  logic        [NTRAIN_W-1:0]              ntrain_r;
  logic        [        15:0]              limit_r;
  logic signed [         3:0][ANGLE_W-1:0] a_r;
  logic signed [         3:0][ANGLE_W-1:0] b_r;
  logic signed [         3:0][    V_W-1:0] vre_r;
  logic signed [         3:0][    V_W-1:0] vim_r;
  logic        [         3:0][    V_W-1:0] mag_r;
  logic        [         3:0][ GAIN_W-1:0] gain_r;
  logic        [    GQ_W-1:0]              gq_r;
  logic                                    img_off_r;
  logic signed [     D_W-1:0]              d_sum;
  logic        [         1:0]              shift_s;

  always_comb begin
    d_sum = '0;
    for (int t = 0; t < 4; t++) begin
      if (NTRAIN_W'(t) < ntrain_r) begin
        d_sum = d_sum + D_W'(vre_r[t]);
      end
    end
  end

  assign shift_s = (ntrain_r == 3'd2) ? 2'd1 : 2'd2;

  // CORDIC
  // Unit values of angle zero and vectors already on the positive x axis need no
  // micro-rotations. They are written in a clock without a CORDIC result instead.
  logic                      cor_vld;
  logic                      cor_ready;
  logic                      cor_take;
  logic                      cor_vector;
  logic signed [    V_W-1:0] cor_x;
  logic signed [    V_W-1:0] cor_y;
  logic signed [ANGLE_W-1:0] cor_z;
  logic        [ WTAG_W-1:0] cor_tag;
  logic                      cor_out_vld;
  logic signed [    V_W-1:0] cor_out_x;
  logic signed [    V_W-1:0] cor_out_y;
  logic signed [ANGLE_W-1:0] cor_out_z;
  logic        [ WTAG_W-1:0] cor_out_tag;
  logic        [        1:0] issue_t;
  logic        [        1:0] issue_tau;
  logic                      issue_ok;
  logic                      issue_exact;
  logic                      direct;
  logic                      issue_next;
  logic signed [ANGLE_W-1:0] issue_angle;
  logic signed [    V_W-1:0] vec_re;
  logic signed [    V_W-1:0] vec_im;
  logic                      out_cur;

  assign issue_t = issue_r[3:2];
  assign issue_tau = issue_r[1:0];
  assign vec_re = vre_r[issue_tau];
  assign vec_im = vim_r[issue_tau];
  assign issue_angle = a_r[issue_tau] - a_r[issue_t];

  always_comb begin
    issue_ok = 1'b0;
    issue_exact = 1'b0;
    if (state_r == WS_ROT) begin
      issue_ok = (issue_t != issue_tau) && (NTRAIN_W'(issue_t) < ntrain_r) &&
          (NTRAIN_W'(issue_tau) < ntrain_r);
      issue_exact = (issue_angle == '0);
    end else if (state_r == WS_VEC) begin
      issue_ok = (NTRAIN_W'(issue_tau) < ntrain_r);
      issue_exact = (vec_im == '0) && (vec_re > 0);
    end
    issue_ok = issue_ok && !issue_r[4];
  end

  assign cor_vld = issue_ok && !issue_exact;
  assign cor_take = cor_vld && cor_ready;
  assign direct = issue_ok && issue_exact && !out_cur;
  assign issue_next = !issue_r[4] && (!issue_ok || cor_take || direct);
  assign cor_vector = (state_r == WS_VEC);
  assign cor_x = cor_vector ? vec_re : V_W'(UNIT);
  assign cor_y = cor_vector ? vec_im : '0;
  assign cor_z = cor_vector ? '0 : issue_angle;
  assign cor_tag = {gen_r, (issue_t[0] == issue_tau[0]), issue_t, issue_tau};

  fgr_cordic_iter #(
      .DATA_W (V_W),
      .ANGLE_W(ANGLE_W),
      .ITER   (14),
      .TAG_W  (WTAG_W)
  ) u_cordic (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_vld   (cor_vld),
      .o_ready (cor_ready),
      .i_vector(cor_vector),
      .i_x     (cor_x),
      .i_y     (cor_y),
      .i_z     (cor_z),
      .i_tag   (cor_tag),
      .o_vld   (cor_out_vld),
      .o_x     (cor_out_x),
      .o_y     (cor_out_y),
      .o_z     (cor_out_z),
      .o_tag   (cor_out_tag)
  );

  // UNIT VALUE TERMS
  // A restart leaves results of the old start in the pipelines, which are dropped by gen.
  logic                      res_vld;
  logic                      out_gen;
  logic                      res_same;
  logic        [        1:0] res_t;
  logic        [        1:0] res_tau;
  logic signed [    V_W-1:0] e_re;
  logic signed [    V_W-1:0] e_im;
  logic signed [    V_W-1:0] term_re;
  logic signed [    V_W-1:0] term_im;
  logic signed [    V_W-1:0] res_mag;
  logic signed [ANGLE_W-1:0] res_angle;

  assign out_gen = cor_out_tag[WTAG_W-1];
  assign out_cur = cor_out_vld && (out_gen == gen_r);
  assign res_vld = out_cur || direct;
  assign res_same = out_cur ? cor_out_tag[4] : (issue_t[0] == issue_tau[0]);
  assign res_t = out_cur ? cor_out_tag[3:2] : issue_t;
  assign res_tau = out_cur ? cor_out_tag[1:0] : issue_tau;
  assign e_re = out_cur ? cor_out_x : V_W'(UNIT);
  assign e_im = out_cur ? cor_out_y : '0;
  assign term_re = res_same ? V_W'(UNIT) - e_re : V_W'(UNIT) + e_re;
  assign term_im = res_same ? -e_im : e_im;
  assign res_mag = out_cur ? cor_out_x : vre_r[res_tau];
  assign res_angle = out_cur ? cor_out_z : '0;

  // DIVIDER
  // The gains of t = 0 .. n_train-2 go first, then Gq with the index of the last symbol.
  logic div_last;
  logic div_cur;
  logic div_take;

  assign div_last = (issue_tau == 2'(ntrain_r - 3'd1));
  assign o_div.vld = (state_r == WS_DIV) && !issue_r[4] && (NTRAIN_W'(issue_tau) < ntrain_r);
  assign o_div.num = div_last ? WDIV_NUM_W'(mag_r[issue_tau]) <<< shift_s :
      WDIV_NUM_W'(mag_r[issue_tau]);
  assign o_div.den = div_last ? WDIV_DEN_W'(d_sum) : WDIV_DEN_W'(mag_r[ntrain_r-3'd1]);
  assign o_div.tag = {gen_r, div_last, issue_tau};
  assign div_take = o_div.vld && i_div_take;
  assign div_cur = i_div.vld && (i_div.tag[3] == gen_r);

  // SEQUENCE
  logic [21:0] cond_rhs;

  // step times n_train - t, which is 1 to 4
  function automatic logic [NCO_W-1:0] times_small(logic [NCO_W-1:0] value, logic [2:0] k);
    case (k)
      3'd2: return value << 1;
      3'd3: return value + (value << 1);
      3'd4: return value << 2;
      default: return value;
    endcase
  endfunction

  always_comb begin
    case (ntrain_r)
      3'd2: cond_rhs = 22'(limit_r) << 2;
      3'd3: cond_rhs = 22'(limit_r) << 3;
      default: cond_rhs = 22'(limit_r) << 4;
    endcase
  end

  // The angles wait for every result of an earlier start to leave the pipelines.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flight_r <= '0;
    end else begin
      flight_r <= flight_r + 6'(cor_take) + 6'(div_take) - 6'(cor_out_vld) - 6'(i_div.vld);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= WS_IDLE;
      gen_r <= 1'b0;
      inc_b_r <= '0;
      mult_r <= '0;
      step_r <= '0;
      count_r <= '0;
      issue_r <= '0;
      pending_r <= '0;
      ntrain_r <= 3'd1;
      limit_r <= '0;
      a_r <= '0;
      b_r <= '0;
      vre_r <= '0;
      vim_r <= '0;
      mag_r <= '0;
      gain_r <= '0;
      gq_r <= '0;
      img_off_r <= 1'b1;
    end else if (restart) begin
      gen_r <= !gen_r;
      issue_r <= '0;
      pending_r <= '0;
      inc_b_r <= inc_now;
      mult_r <= MULT_W'((MULT_W'(1) << i_fft_log2) + MULT_W'(i_cp));
      step_r <= '0;
      count_r <= '0;
      ntrain_r <= i_ntrain;
      limit_r <= i_limit;
      a_r <= '0;
      b_r <= '0;
      vre_r <= '0;
      vim_r <= '0;
      for (int t = 0; t < 4; t++) begin
        gain_r[t] <= GAIN_W'(UNIT);
      end
      gq_r <= '0;
      img_off_r <= 1'b1;
      state_r <= (i_ntrain == 3'd1) ? WS_DONE : WS_STEP;
    end else begin
      case (state_r)
        // 2 inc_b (N + cp), one bit of N + cp per clock
        WS_STEP: begin
          if (mult_r[count_r]) begin
            step_r <= step_r + (NCO_W'(inc_b_r) << (count_r + 4'd1));
          end
          count_r <= count_r + 1'b1;
          if (count_r == 4'(MULT_W - 1)) begin
            state_r <= WS_ANGLE;
          end
        end
        WS_ANGLE: begin
          if (flight_r == '0) begin
            state_r <= WS_ROT;
          end
          for (int t = 0; t < 4; t++) begin
            a_r[t] <= ANGLE_W'(times_small(step_r, ntrain_r - 3'(t)) >> 8);
          end
          issue_r   <= '0;
          pending_r <= '0;
        end
        WS_ROT: begin
          if (issue_next) begin
            issue_r <= issue_r + 1'b1;
          end
          pending_r <= pending_r + 5'(cor_take) - 5'(out_cur);
          if (res_vld) begin
            vre_r[res_t] <= vre_r[res_t] + term_re;
            vim_r[res_t] <= vim_r[res_t] + term_im;
          end
          if (issue_r[4] && pending_r == 5'(out_cur)) begin
            state_r <= WS_COND;
          end
        end
        WS_COND: begin
          issue_r   <= '0;
          pending_r <= '0;
          if ((d_sum <= 0) || ((22'(d_sum) << 2) < cond_rhs)) begin
            a_r <= '0;
            state_r <= WS_DONE;
          end else begin
            img_off_r <= 1'b0;
            state_r   <= WS_VEC;
          end
        end
        WS_VEC: begin
          if (issue_next) begin
            issue_r <= (issue_r[1:0] == 2'd3) ? 5'h10 : issue_r + 1'b1;
          end
          pending_r <= pending_r + 5'(cor_take) - 5'(out_cur);
          if (res_vld) begin
            mag_r[res_tau] <= res_mag;
            b_r[res_tau]   <= res_angle;
          end
          if (issue_r[4] && pending_r == 5'(out_cur)) begin
            issue_r   <= '0;
            pending_r <= '0;
            state_r   <= WS_DIV;
          end
        end
        WS_DIV: begin
          if (!issue_r[4] && (!o_div.vld || div_take)) begin
            issue_r <= (issue_r[1:0] == 2'd3) ? 5'h10 : issue_r + 1'b1;
          end
          pending_r <= pending_r + 5'(div_take) - 5'(div_cur);
          if (div_cur) begin
            if (i_div.tag[2]) begin
              gq_r <= GQ_W'(i_div.q);
            end else begin
              gain_r[i_div.tag[1:0]] <= (i_div.q > 18'sd65535) ? GAIN_W'(65535) : GAIN_W'(i_div.q);
            end
          end
          if (issue_r[4] && pending_r == 5'(div_cur)) begin
            state_r <= WS_DONE;
          end
        end
        default: begin
        end
      endcase
    end
  end

  assign o_ready = (state_r == WS_DONE) && !restart;
  assign o_img_off = img_off_r;
  assign o_a = a_r;
  assign o_b = b_r;
  assign o_gain = gain_r;
  assign o_gq = gq_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_flight_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flight_r <= 6'd40)
  else $error("fgr_est_weight: more results in flight than the pipelines hold");

  a_pending_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r <= 5'd16)
  else $error("fgr_est_weight: more results pending than issued");

  a_gain_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == WS_DONE) && !img_off_r |-> gain_r[ntrain_r-3'd1] == GAIN_W'(UNIT))
  else $error("fgr_est_weight: last symbol gain is not one");
`endif

endmodule
