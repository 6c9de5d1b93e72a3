// Front-end alignment: per-chain strobe FIFOs, sample-time issue and gain-step blanking.
module fgr_fe_align
  import fgr_pkg::*;
#(
    parameter int NUM_CHAINS = 4
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic [NUM_CHAINS-1:0]            i_chain_mask,
    input  logic [           7:0]            i_blank_len,
    input  logic [NUM_CHAINS-1:0]            i_adc_stb,
    input  logic [NUM_CHAINS-1:0][ADC_W-1:0] i_adc_i,
    input  logic [NUM_CHAINS-1:0][ADC_W-1:0] i_adc_q,
    input  logic [NUM_CHAINS-1:0][AGC_W-1:0] i_agc_gain,
    output logic [NUM_CHAINS-1:0]            o_adc_ovr,
    output logic [NUM_CHAINS-1:0]            o_gain_step,
    output logic                             o_vld,
    output logic [    SIDX_W-1:0]            o_sidx,
    output logic [   CHAIN_W-1:0]            o_chain,
    output logic                             o_first,
    output logic                             o_last,
    output logic                             o_en,
    output logic                             o_pop,
    output logic                             o_blank,
    output logic [     ADC_W-1:0]            o_i,
    output logic [     ADC_W-1:0]            o_q
);

  // CONSTANTS
  localparam int ALIGN_DEPTH = 4;
  localparam int PTR_W = 2;
  localparam int COUNT_W = 3;
  localparam logic [COUNT_W-1:0] FULL_COUNT = 3'd4;
  localparam logic [CHAIN_W-1:0] LAST_CHAIN = CHAIN_W'(NUM_CHAINS - 1);
  localparam int ISSUE_GAP = 4;  // clocks between sample times

  typedef logic [ADC_W-1:0] code_t;

  // ALIGNMENT FIFOS
  code_t fifo_i[NUM_CHAINS][ALIGN_DEPTH];
  code_t fifo_q[NUM_CHAINS][ALIGN_DEPTH];
  logic [PTR_W-1:0] wr_ptr_r[NUM_CHAINS];
  logic [PTR_W-1:0] rd_ptr_r[NUM_CHAINS];
  logic [COUNT_W-1:0] count_r[NUM_CHAINS];
  logic [NUM_CHAINS-1:0] chain_en;  // mask the FIFOs and the issue run with
  logic [NUM_CHAINS-1:0] mask_r;
  logic mask_take;
  logic [NUM_CHAINS-1:0] push;
  logic [NUM_CHAINS-1:0] keep;
  logic [NUM_CHAINS-1:0] pop;
  logic [NUM_CHAINS-1:0] ovr_nxt;
  logic all_ready;

  // ISSUE
  logic busy_r;
  logic [CHAIN_W-1:0] beat_r;
  logic [1:0] gap_r;
  logic [SIDX_W-1:0] sidx_r;
  logic start;
  logic issue;
  logic [CHAIN_W-1:0] issue_chain;
  code_t issue_i;
  code_t issue_q;
  logic issue_blank;
  logic issue_en;
  logic issue_pop;

  // GAIN STEPS
  logic [AGC_W-1:0] gain_r[NUM_CHAINS];
  logic gain_vld_r;
  logic [NUM_CHAINS-1:0] step_nxt;
  logic [7:0] blank_cnt_r[NUM_CHAINS];

  // MASK CHANGE
  // A new chain_mask is taken only between sample times and the FIFOs are left as they are.
  // Disabled chains keep capturing in step with the others, so a mask change loses no sample
  // time and sidx stays equal to the ADC sample count.
  assign mask_take = (i_chain_mask != mask_r) && !busy_r;
  assign chain_en  = mask_take ? i_chain_mask : mask_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) mask_r <= '0;
    else if (mask_take) mask_r <= i_chain_mask;
  end

  // ALIGNMENT
  always_comb begin
    for (int c = 0; c < NUM_CHAINS; c++) begin
      push[c] = i_adc_stb[c];
      pop[c] = issue && (issue_chain == c[CHAIN_W-1:0]) && (chain_en[c] || (count_r[c] != '0));
      keep[c] = push[c] && ((count_r[c] != FULL_COUNT) || pop[c]);
      ovr_nxt[c] = push[c] && !keep[c] && chain_en[c];
    end
  end

  always_comb begin
    all_ready = |chain_en;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (chain_en[c] && (count_r[c] == '0)) all_ready = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CHAINS; c++) begin
        wr_ptr_r[c] <= '0;
        rd_ptr_r[c] <= '0;
        count_r[c]  <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_CHAINS; c++) begin
        if (keep[c]) wr_ptr_r[c] <= wr_ptr_r[c] + 1'b1;
        if (pop[c]) rd_ptr_r[c] <= rd_ptr_r[c] + 1'b1;
        if (keep[c] && !pop[c]) count_r[c] <= count_r[c] + 1'b1;
        else if (pop[c] && !keep[c]) count_r[c] <= count_r[c] - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (keep[c]) begin
        fifo_i[c][wr_ptr_r[c]] <= i_adc_i[c];
        fifo_q[c][wr_ptr_r[c]] <= i_adc_q[c];
      end
    end
  end

  // ISSUE
  assign start = !busy_r && (gap_r == 2'd3) && all_ready;
  assign issue = start || busy_r;
  assign issue_chain = busy_r ? beat_r : '0;

  always_comb begin
    issue_i = '0;
    issue_q = '0;
    issue_blank = 1'b0;
    issue_en = 1'b0;
    issue_pop = 1'b0;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (issue_chain == c[CHAIN_W-1:0]) begin
        issue_i = fifo_i[c][rd_ptr_r[c]];
        issue_q = fifo_q[c][rd_ptr_r[c]];
        issue_blank = (blank_cnt_r[c] != '0);
        issue_en = issue && chain_en[c];
        issue_pop = pop[c];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      beat_r <= '0;
      gap_r  <= 2'd3;
      sidx_r <= '0;
    end else begin
      if (start) begin
        gap_r  <= '0;
        sidx_r <= sidx_r + 1'b1;
      end else if (gap_r != 2'd3) begin
        gap_r <= gap_r + 1'b1;
      end
      if (issue) begin
        if (issue_chain == LAST_CHAIN) begin
          busy_r <= 1'b0;
          beat_r <= '0;
        end else begin
          busy_r <= 1'b1;
          beat_r <= issue_chain + 1'b1;
        end
      end
    end
  end

  // GAIN STEPS AND BLANKING
  always_comb begin
    for (int c = 0; c < NUM_CHAINS; c++) begin
      step_nxt[c] = gain_vld_r && i_chain_mask[c] && (i_agc_gain[c] != gain_r[c]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gain_vld_r  <= 1'b0;
      o_gain_step <= '0;
      o_adc_ovr   <= '0;
      for (int c = 0; c < NUM_CHAINS; c++) begin
        gain_r[c]      <= '0;
        blank_cnt_r[c] <= '0;
      end
    end else begin
      gain_vld_r  <= 1'b1;
      o_gain_step <= step_nxt;
      o_adc_ovr   <= ovr_nxt;
      for (int c = 0; c < NUM_CHAINS; c++) begin
        gain_r[c] <= i_agc_gain[c];
        if (step_nxt[c]) begin
          blank_cnt_r[c] <= i_blank_len;
        end else if (!i_chain_mask[c]) begin
          blank_cnt_r[c] <= '0;
        end else if (issue && (issue_chain == c[CHAIN_W-1:0]) && (blank_cnt_r[c] != '0)) begin
          blank_cnt_r[c] <= blank_cnt_r[c] - 1'b1;
        end
      end
    end
  end

  // OUTPUT REGISTER
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_vld   <= 1'b0;
      o_sidx  <= '0;
      o_chain <= '0;
      o_first <= 1'b0;
      o_last  <= 1'b0;
      o_en    <= 1'b0;
      o_pop   <= 1'b0;
      o_blank <= 1'b0;
      o_i     <= '0;
      o_q     <= '0;
    end else begin
      o_vld   <= issue;
      o_sidx  <= start ? sidx_r : o_sidx;
      o_chain <= issue_chain;
      o_first <= (issue_chain == '0);
      o_last  <= (issue_chain == LAST_CHAIN);
      o_en    <= issue_en;
      o_pop   <= issue_pop;
      o_blank <= issue_blank;
      o_i     <= issue_pop ? issue_i : '0;
      o_q     <= issue_pop ? issue_q : '0;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar c = 0; c < NUM_CHAINS; c++) begin : g_assert
    a_count_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r[c] <= FULL_COUNT);
    a_pop_not_empty :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) pop[c] |-> count_r[c] != '0);
    a_overrun_enabled_only :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ovr_nxt[c] |-> chain_en[c]);
    a_mask_steady :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r |=> $stable(mask_r));
  end

  a_sample_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |=> !start [* (ISSUE_GAP - 1)]);
  a_no_x :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_vld, o_adc_ovr, o_gain_step}
  ) && (!o_vld || !$isunknown(
      {o_sidx, o_chain, o_i, o_q}
  )));
`endif

endmodule
