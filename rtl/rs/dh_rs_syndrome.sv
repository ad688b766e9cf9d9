// Syndrome accumulation of the received packet, one byte per cycle.
module dh_rs_syndrome
  import dh_pkg::pkt_desc_t;
  import dh_rs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // RECEIVED BYTES
    input  logic            i_in_valid,
    output logic            o_in_ready,
    input  logic      [7:0] i_in_data,
    input  logic            i_in_sop,
    input  pkt_desc_t       i_in_desc,

    // SYNDROMES
    output logic                      o_syn_valid,
    input  logic                      i_syn_ready,
    output gf_t       [RS_PARITY-1:0] o_syn,
    output pkt_desc_t                 o_syn_desc
);

  logic                      accept;
  logic                      take;
  logic                      first;
  logic                      last;

  logic      [    POS_W-1:0] count_r;
  logic      [    POS_W-1:0] count_nxt;
  logic                      full_r;
  logic                      full_nxt;
  gf_t       [RS_PARITY-1:0] syn_r;
  gf_t       [RS_PARITY-1:0] syn_nxt;
  pkt_desc_t                 desc_r;

  // INPUT HANDSHAKE
  // Ready can only be low at a packet boundary, because full_r is set after
  // byte 203 and cleared when the key equation takes the syndromes. Only the
  // port is gated by the reset, which keeps the reset net off the enables.
  assign accept     = !full_r || i_syn_ready;
  assign o_in_ready = i_rst_n && accept;
  assign take       = i_in_valid && accept;
  assign first      = (count_r == '0);
  assign last       = (count_r == POS_W'(RS_N - 1));

  // HORNER STEP
  always_comb begin
    for (int j = 0; j < RS_PARITY; j++) begin
      syn_nxt[j] = (first ? '0 : gf_mul(syn_r[j], GF_EXP[j])) ^ i_in_data;
    end
  end

  // BYTE COUNT
  always_comb begin
    count_nxt = count_r;
    full_nxt  = full_r && !i_syn_ready;
    if (take) begin
      count_nxt = last ? '0 : count_r + 1'b1;
      full_nxt  = last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      full_r  <= 1'b0;
    end else begin
      count_r <= count_nxt;
      full_r  <= full_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      syn_r <= syn_nxt;
    end
    if (take && first) begin
      desc_r <= i_in_desc;
    end
  end

  assign o_syn_valid = full_r;
  assign o_syn       = syn_r;
  assign o_syn_desc  = desc_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_sop_on_first_byte :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) take |-> (i_in_sop == first))
  else $error("i_in_sop must mark exactly byte 0 of every packet");

  a_ready_in_packet :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) !first |-> o_in_ready)
  else $error("o_in_ready fell in mid-packet");

  a_full_at_boundary :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) full_r |-> first);

  a_syn_hold :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) o_syn_valid && !i_syn_ready |=> o_syn_valid && $stable(
      o_syn
  ) && $stable(
      o_syn_desc
  ));
`endif

endmodule
