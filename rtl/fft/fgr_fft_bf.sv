// Radix-2 single-delay-feedback butterfly stage of the FFT pipeline.
module fgr_fft_bf #(
    parameter int STAGE   = 0,  // delay 2^STAGE
    parameter int IN_W    = 16,
    parameter int OUT_W   = 17,
    parameter int IDX_W   = 9,
    parameter int ID_W    = 3,
    parameter bit USE_RAM = 1'b0,
    parameter bit ROTATE  = 1'b0  // -j after the stage
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic        [IDX_W-1:0] i_mask,   // N-1
    input  logic                    i_vld,
    input  logic        [IDX_W-1:0] i_idx,
    input  logic        [ ID_W-1:0] i_id,     // block of the sample
    input  logic signed [ IN_W-1:0] i_re,
    input  logic signed [ IN_W-1:0] i_im,
    output logic                    o_vld,
    output logic        [IDX_W-1:0] o_idx,
    output logic        [ ID_W-1:0] o_id,
    output logic signed [OUT_W-1:0] o_re,
    output logic signed [OUT_W-1:0] o_im
);

  localparam int DELAY = 2 ** STAGE;
  localparam int CNT_W = STAGE + 2;
  localparam logic [STAGE:0] SUB_LAST = '1;
  localparam logic [IDX_W-1:0] HALF_BIT = IDX_W'(DELAY);

  // BUTTERFLY
  logic                    second;
  logic                    sub_last;
  logic signed [OUT_W-1:0] head_re;
  logic signed [OUT_W-1:0] head_im;
  logic signed [OUT_W-1:0] in_re;
  logic signed [OUT_W-1:0] in_im;
  logic signed [OUT_W-1:0] fb_re;
  logic signed [OUT_W-1:0] fb_im;
  logic signed [OUT_W-1:0] out_re;
  logic signed [OUT_W-1:0] out_im;
  logic                    out_vld;
  logic        [CNT_W-1:0] diff_left_r;
  logic        [CNT_W-1:0] diff_left_nxt;
  logic        [IDX_W-1:0] out_cnt_r;
  logic        [IDX_W-1:0] out_cnt_nxt;
  logic        [IDX_W-1:0] out_idx;
  logic        [ ID_W-1:0] out_id;
  logic        [ ID_W-1:0] diff_id_r;

  assign second   = i_vld && i_idx[STAGE];
  assign sub_last = second && (i_idx[STAGE:0] == SUB_LAST);
  assign in_re    = OUT_W'(i_re);
  assign in_im    = OUT_W'(i_im);

  always_comb begin
    if (second) begin
      out_re = head_re + in_re;
      out_im = head_im + in_im;
      fb_re  = head_re - in_re;
      fb_im  = head_im - in_im;
    end else begin
      out_re = head_re;
      out_im = head_im;
      fb_re  = in_re;
      fb_im  = in_im;
    end
  end

  // The differences of a sub-block leave exactly D clocks after they were stored.
  assign out_vld = second || (diff_left_r != '0);

  always_comb begin
    diff_left_nxt = diff_left_r;
    if (sub_last) begin
      diff_left_nxt = CNT_W'(DELAY);
    end else if (diff_left_r != '0) begin
      diff_left_nxt = diff_left_r - 1'b1;
    end
  end

  // A sum takes its position and block from the input and the differences count on from it, so
  // a block cut short by a flush leaves no offset for the next block.
  assign out_idx     = second ? (i_idx & ~HALF_BIT) : out_cnt_r;
  assign out_id      = second ? i_id : diff_id_r;
  assign out_cnt_nxt = out_vld ? ((out_idx + 1'b1) & i_mask) : out_cnt_r;

  // DELAY LINE
  if (USE_RAM) begin : g_ram
    logic [  STAGE-1:0] ptr_r;
    logic [  STAGE-1:0] ptr_ahead;
    logic [2*OUT_W-1:0] rdata;

    assign ptr_ahead = ptr_r + 1'b1;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ptr_r <= '0;
      end else begin
        ptr_r <= ptr_ahead;
      end
    end

    // Reading one address ahead of the write gives a delay of exactly D with no port collision.
    fgr_ram_2p #(
        .DEPTH(DELAY),
        .WIDTH(2 * OUT_W)
    ) u_ram (
        .i_clk    (i_clk),
        .i_a_en   (1'b1),
        .i_a_we   (1'b1),
        .i_a_addr (ptr_r),
        .i_a_wdata({fb_re, fb_im}),
        // Port A only writes, so its read data is left open.
        /* verilator lint_off PINCONNECTEMPTY */
        .o_a_rdata(),
        /* verilator lint_on PINCONNECTEMPTY */
        .i_b_en   (1'b1),
        .i_b_we   (1'b0),
        .i_b_addr (ptr_ahead),
        .i_b_wdata('0),
        .o_b_rdata(rdata)
    );

    assign head_re = signed'(rdata[2*OUT_W-1:OUT_W]);
    assign head_im = signed'(rdata[OUT_W-1:0]);
  end else begin : g_flop
    logic [2*OUT_W-1:0] line_r[DELAY];

    always_ff @(posedge i_clk) begin
      line_r[0] <= {fb_re, fb_im};
      for (int i = 1; i < DELAY; i++) begin
        line_r[i] <= line_r[i-1];
      end
    end

    assign head_re = signed'(line_r[DELAY-1][2*OUT_W-1:OUT_W]);
    assign head_im = signed'(line_r[DELAY-1][OUT_W-1:0]);
  end

  // OUTPUT REGISTER
  logic rotate;

  if (ROTATE) begin : g_rotate
    assign rotate = out_idx[STAGE] && out_idx[STAGE-1];
  end else begin : g_straight
    assign rotate = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      diff_left_r <= '0;
      out_cnt_r   <= '0;
      diff_id_r   <= '0;
      o_vld       <= 1'b0;
      o_idx       <= '0;
      o_id        <= '0;
      o_re        <= '0;
      o_im        <= '0;
    end else begin
      diff_left_r <= diff_left_nxt;
      out_cnt_r   <= out_cnt_nxt;
      diff_id_r   <= out_id;
      o_vld       <= out_vld;
      o_idx       <= out_idx;
      o_id        <= out_id;
      if (!out_vld) begin
        o_re <= '0;
        o_im <= '0;
      end else if (rotate) begin
        o_re <= out_im;
        o_im <= -out_re;
      end else begin
        o_re <= out_re;
        o_im <= out_im;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) second |-> diff_left_r == '0)
  else $error("fgr_fft_bf: stage %0d sub-block overlaps pending differences", STAGE);

  a_idx_in_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_vld |-> (i_idx & ~i_mask) == '0)
  else $error("fgr_fft_bf: stage %0d position beyond N", STAGE);
`endif

endmodule
