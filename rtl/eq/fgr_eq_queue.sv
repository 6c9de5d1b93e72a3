// Queue of the two tone-buffer halves that eq owns, with the flush of each waiting symbol.
module fgr_eq_queue
  import fgr_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic     [      1:0] i_flush,
    input  logic                 i_push,
    input  logic                 i_pp,
    input  fgr_tag_t             i_tag,
    input  logic                 i_pop,
    output logic                 o_vld,
    output logic                 o_pp,
    output logic                 o_flushed,
    output fgr_tag_t             o_tag,
    output logic                 o_flush_hit
);

  logic     [1:0] q_vld_r;
  logic     [1:0] q_pp_r;
  logic     [1:0] q_flushed_r;
  fgr_tag_t [1:0] q_tag_r;
  logic     [1:0] q_flush_hit;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      q_flush_hit[i] = q_vld_r[i] && i_flush[q_tag_r[i].slot];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q_vld_r     <= '0;
      q_pp_r      <= '0;
      q_flushed_r <= '0;
      q_tag_r     <= '0;
    end else begin
      if (i_pop) begin
        q_vld_r     <= {1'b0, q_vld_r[1]};
        q_pp_r      <= {1'b0, q_pp_r[1]};
        q_flushed_r <= {1'b0, q_flushed_r[1] || q_flush_hit[1]};
        q_tag_r[0]  <= q_tag_r[1];
        if (i_push) begin
          if (q_vld_r[1]) begin
            q_vld_r[1]     <= 1'b1;
            q_pp_r[1]      <= i_pp;
            q_flushed_r[1] <= 1'b0;
            q_tag_r[1]     <= i_tag;
          end else begin
            q_vld_r[0]     <= 1'b1;
            q_pp_r[0]      <= i_pp;
            q_flushed_r[0] <= 1'b0;
            q_tag_r[0]     <= i_tag;
          end
        end
      end else begin
        q_flushed_r <= q_flushed_r | q_flush_hit;
        if (i_push) begin
          if (q_vld_r[0]) begin
            q_vld_r[1]     <= 1'b1;
            q_pp_r[1]      <= i_pp;
            q_flushed_r[1] <= 1'b0;
            q_tag_r[1]     <= i_tag;
          end else begin
            q_vld_r[0]     <= 1'b1;
            q_pp_r[0]      <= i_pp;
            q_flushed_r[0] <= 1'b0;
            q_tag_r[0]     <= i_tag;
          end
        end
      end
    end
  end

  // HEAD
  assign o_vld = q_vld_r[0];
  assign o_pp = q_pp_r[0];
  assign o_flushed = q_flushed_r[0];
  assign o_tag = q_tag_r[0];
  assign o_flush_hit = q_flush_hit[0];

  // ASSERTIONS
`ifndef SYNTHESIS
  a_queue_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !(q_vld_r[1] && !i_pop))
  else $error("fgr_eq_queue: third owned tone-buffer half announced");
`endif

endmodule
