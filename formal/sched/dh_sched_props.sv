// Channel and order properties of two marked samples through the scheduler.
module dh_sched_props
  import dh_pkg::*;
#(
    parameter int NUM_CHANNELS = 2,
    localparam int CH_W = $clog2(NUM_CHANNELS),
    localparam int PACK_W = 2 * IN_W
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [CH_W-1:0] i_chan,  // channel of the marked samples
    input logic [PACK_W-1:0] i_mark_a,  // accepted first
    input logic [PACK_W-1:0] i_mark_b,  // accepted after the first
    input logic i_s_tvalid,
    input logic o_s_tready,
    // Only the sample bits and the token's channel and sample are compared
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [31:0] i_s_tdata,
    input logic o_tok_valid,
    input tok_t o_tok
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic [PACK_W-1:0] in_sample;
  logic [PACK_W-1:0] tok_sample;
  logic accepted;
  logic in_a;
  logic in_b;
  logic out_a;
  logic out_b;

  // MARK TRACKING
  logic a_in_r;
  logic b_in_r;
  logic a_out_r;
  logic b_out_r;

  assign in_sample = {i_s_tdata[16+:IN_W], i_s_tdata[IN_W-1:0]};
  assign tok_sample = {o_tok.data.im[IN_W-1:0], o_tok.data.re[IN_W-1:0]};
  assign accepted = i_s_tvalid && o_s_tready;
  assign in_a = accepted && (in_sample == i_mark_a);
  assign in_b = accepted && (in_sample == i_mark_b);
  assign out_a = o_tok_valid && o_tok.data_valid && (tok_sample == i_mark_a);
  assign out_b = o_tok_valid && o_tok.data_valid && (tok_sample == i_mark_b);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_in_r  <= 1'b0;
      b_in_r  <= 1'b0;
      a_out_r <= 1'b0;
      b_out_r <= 1'b0;
    end else begin
      a_in_r  <= a_in_r || in_a;
      b_in_r  <= b_in_r || in_b;
      a_out_r <= a_out_r || out_a;
      b_out_r <= b_out_r || out_b;
    end
  end

  // PROPERTIES OF ONE EXPRESSION
  a_a_own_channel :
  assert property (@(posedge i_clk) !(i_rst_n && out_a) || (o_tok.hdr.chan == chan_t'(i_chan)));

  a_b_own_channel :
  assert property (@(posedge i_clk) !(i_rst_n && out_b) || (o_tok.hdr.chan == chan_t'(i_chan)));

  a_a_accepted_first :
  assert property (@(posedge i_clk) !(i_rst_n && out_a) || a_in_r);

  a_b_accepted_first :
  assert property (@(posedge i_clk) !(i_rst_n && out_b) || b_in_r);

  a_a_once :
  assert property (@(posedge i_clk) !(i_rst_n && out_a) || !a_out_r);

  a_b_once :
  assert property (@(posedge i_clk) !(i_rst_n && out_b) || !b_out_r);

  a_in_order :
  assert property (@(posedge i_clk) !(i_rst_n && out_a) || !b_out_r);

  // REACHABILITY
  c_both_in_order :
  cover property (@(posedge i_clk) i_rst_n && out_b && a_out_r);

  // CONCURRENT FORM
`ifndef FORMAL
  sa_own_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (out_a || out_b) |-> (o_tok.hdr.chan == chan_t'(i_chan)))
  else $error("dh_sched_props: marked sample on channel %0d", o_tok.hdr.chan);

  sa_a_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_a |=> always !out_a)
  else $error("dh_sched_props: first marked sample sent twice");

  sa_b_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_b |=> always !out_b)
  else $error("dh_sched_props: second marked sample sent twice");

  sa_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_b |-> always !out_a)
  else $error("dh_sched_props: marked samples sent out of order");

  sa_from_input :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (out_a |-> a_in_r) and(out_b |-> b_in_r))
  else $error("dh_sched_props: marked sample sent before it was accepted");
`endif

endmodule
