// Carrier-frequency mailbox of the derotator against a reference model of its rules.
module dh_mailbox_props
  import dh_pkg::*;
#(
    parameter int NUM_CHANNELS = 2,
    parameter int FOFF_W = 24,
    parameter int SUM_W = 28,
    parameter int COUNT_W = 5,
    localparam int CH_W = $clog2(NUM_CHANNELS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [NUM_CHANNELS-1:0] i_restart,
    input logic i_tok_valid,
    input tok_t i_tok,
    input logic i_foff_valid,
    input chan_t i_foff_chan,
    input logic signed [FOFF_W-1:0] i_foff,
    input logic signed [NUM_CHANNELS-1:0][SUM_W-1:0] i_sum,  // the unit's mailbox registers
    input logic [NUM_CHANNELS-1:0][COUNT_W-1:0] i_count
);

  localparam logic signed [SUM_W-1:0] SUM_MAX = {1'b0, {(SUM_W - 1) {1'b1}}};
  localparam logic signed [SUM_W-1:0] SUM_MIN = {1'b1, {(SUM_W - 1) {1'b0}}};
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  // REFERENCE MODEL
  // A post is added to its channel's sum and counted. The slot's first token
  // reads and clears its channel's mailbox, and a post in that cycle starts the
  // new sum. A restart empties the mailbox and drops a post of that cycle.
  logic signed [NUM_CHANNELS-1:0][SUM_W-1:0] sum_r;
  logic [NUM_CHANNELS-1:0][COUNT_W-1:0] count_r;
  logic signed [NUM_CHANNELS-1:0][SUM_W-1:0] sum_nxt;
  logic [NUM_CHANNELS-1:0][COUNT_W-1:0] count_nxt;
  logic [NUM_CHANNELS-1:0] post;
  logic [NUM_CHANNELS-1:0] read;

  function automatic logic signed [SUM_W-1:0] saturated(logic signed [SUM_W-1:0] sum,
                                                        logic signed [FOFF_W-1:0] value);
    logic signed [SUM_W:0] wide;
    wide = (SUM_W + 1)'(sum) + (SUM_W + 1)'(value);
    if (wide > (SUM_W + 1)'(SUM_MAX)) return SUM_MAX;
    if (wide < (SUM_W + 1)'(SUM_MIN)) return SUM_MIN;
    return SUM_W'(wide);
  endfunction

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      post[c] = i_foff_valid && (i_foff_chan == chan_t'(c));
      read[c] = i_tok_valid && i_tok.hdr.first && (i_tok.hdr.chan == chan_t'(c));
      sum_nxt[c] = sum_r[c];
      count_nxt[c] = count_r[c];
      if (i_restart[c]) begin
        sum_nxt[c]   = '0;
        count_nxt[c] = '0;
      end else if (post[c] && read[c]) begin
        sum_nxt[c]   = SUM_W'(i_foff);
        count_nxt[c] = COUNT_W'(1);
      end else if (post[c]) begin
        sum_nxt[c]   = saturated(sum_r[c], i_foff);
        count_nxt[c] = (count_r[c] == COUNT_MAX) ? COUNT_MAX : count_r[c] + 1'b1;
      end else if (read[c]) begin
        sum_nxt[c]   = '0;
        count_nxt[c] = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_r   <= '0;
      count_r <= '0;
    end else begin
      sum_r   <= sum_nxt;
      count_r <= count_nxt;
    end
  end

  // PROPERTIES OF ONE EXPRESSION
  // Each channel's mailbox equals the model, which moves only on that
  // channel's posts, reads and restarts.
  logic mailbox_equal;
  assign mailbox_equal = (i_sum == sum_r) && (i_count == count_r);

  a_mailbox_equal :
  assert property (@(posedge i_clk) !i_rst_n || mailbox_equal);

  // A read that meets a post and a saturated sum are both reachable
  c_read_meets_post :
  cover property (@(posedge i_clk) i_rst_n && (post & read) != '0 && (count_r != '0));

  c_sum_saturated :
  cover property (@(posedge i_clk) i_rst_n && (sum_r[0] == SUM_MAX));

  // CONCURRENT FORM
`ifndef FORMAL
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    sa_own_events_only :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && !i_restart[c] && !post[c] && !read[c] |=> $stable(
        i_sum[c]
    ) && $stable(
        i_count[c]
    ))
    else $error("dh_mailbox_props: mailbox of channel %0d changed without its own event", c);

    sa_read_keeps_post :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && post[c] && read[c] && !i_restart[c] |=> (i_sum[c] == SUM_W'($past(
        i_foff
    ))) && (i_count[c] == 1))
    else $error("dh_mailbox_props: channel %0d lost the post that met its read", c);

    sa_restart_empties :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_restart[c] |=> (i_sum[c] == '0) && (i_count[c] == '0))
    else $error("dh_mailbox_props: channel %0d mailbox not empty after a restart", c);

    sa_post_adds :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && post[c] && !read[c] && !i_restart[c] |=> (i_sum[c] == $past(
        sum_nxt[c]
    )) && (i_count[c] == $past(
        count_nxt[c]
    )))
    else $error("dh_mailbox_props: channel %0d post not added once", c);
  end
`endif

endmodule
