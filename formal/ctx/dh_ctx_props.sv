// Reference model and delivery properties of the context store.
module dh_ctx_props
  import dh_pkg::*;
#(
    parameter int NUM_CHANNELS = 2,
    parameter int CTX_W = 5,
    parameter int WORD_W = 2,
    parameter int DRAIN_CYCLES = 0,
    parameter logic [CTX_W-1:0] RESET_CTX = '0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_swap,
    input chan_t i_swap_chan,
    input logic [NUM_CHANNELS-1:0] i_restart,
    input chan_t o_work_chan,
    input logic [CTX_W-1:0] o_work,
    input logic i_work_we,
    input logic [CTX_W-1:0] i_work_d,
    input chan_t o_retired_chan,
    input logic o_retired_open,
    input logic [CTX_W-1:0] o_retired,
    input logic i_retired_we,
    input logic [CTX_W-1:0] i_retired_d
);

  localparam int CH_W = $clog2(NUM_CHANNELS);
  localparam int PHASE_W = $clog2(SLOT_CYCLES + 2);
  localparam int WORDS = (CTX_W + WORD_W - 1) / WORD_W;
  // The retired set is defined until the first prefetched word replaces it
  localparam int RETIRED_LAST = DRAIN_CYCLES + WORDS + 2;

  // MODEL STATE
  logic [NUM_CHANNELS-1:0][CTX_W-1:0] saved_r;  // last context written for each channel
  logic [NUM_CHANNELS-1:0] fresh_r;  // restarted since the channel's last swap in
  logic [CTX_W-1:0] work_r;
  chan_t work_chan_r;
  chan_t retired_chan_r;
  logic started_r;  // a swap has happened since reset
  logic retired_known_r;  // the retired set holds a context delivered since reset
  logic [PHASE_W-1:0] phase_r;  // cycles since the last swap, saturating

  logic [CTX_W-1:0] outgoing;
  logic [CTX_W-1:0] delivered;
  logic delivered_fresh;
  logic [CH_W-1:0] swap_index;
  logic open_expected;

  assign swap_index = i_swap_chan[CH_W-1:0];
  assign outgoing = i_work_we ? i_work_d : work_r;
  assign delivered_fresh = fresh_r[swap_index] || i_restart[swap_index];
  assign delivered = delivered_fresh ? RESET_CTX : saved_r[swap_index];
  assign open_expected = started_r && (phase_r >= PHASE_W'(1)) && (phase_r <= PHASE_W'(DRAIN_CYCLES));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r <= '1;
      work_chan_r <= chan_t'(NUM_CHANNELS - 1);
      started_r <= 1'b0;
      retired_known_r <= 1'b0;
      phase_r <= '1;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (i_swap && (swap_index == CH_W'(c))) begin
          fresh_r[c] <= 1'b0;
        end else if (i_restart[c]) begin
          fresh_r[c] <= 1'b1;
        end
      end
      if (i_swap) begin
        work_chan_r <= i_swap_chan;
        started_r <= 1'b1;
        retired_known_r <= started_r;
        phase_r <= PHASE_W'(1);
      end else if (phase_r != '1) begin
        phase_r <= phase_r + PHASE_W'(1);
      end
    end
  end

  // The saved contexts hold data only, so they need no reset
  always_ff @(posedge i_clk) begin
    if (i_swap) begin
      work_r <= delivered;
      retired_chan_r <= work_chan_r;
      saved_r[work_chan_r[CH_W-1:0]] <= outgoing;
    end else begin
      work_r <= outgoing;
      if (i_retired_we) begin
        saved_r[retired_chan_r[CH_W-1:0]] <= i_retired_d;
      end
    end
  end

  // PROPERTIES OF ONE EXPRESSION
  // These are the form that the proof takes, and the simulation runs them too.
  a_work_chan :
  assert property (@(posedge i_clk) !(i_rst_n && started_r) || (o_work_chan == work_chan_r));

  a_work :
  assert property (@(posedge i_clk) !(i_rst_n && started_r) || (o_work == work_r));

  a_retired_chan :
  assert property (@(posedge i_clk) !(i_rst_n && started_r) || (o_retired_chan == retired_chan_r));

  a_retired :
  assert property (@(posedge i_clk)
    !(i_rst_n && retired_known_r && (phase_r <= PHASE_W'(RETIRED_LAST))) ||
    (o_retired == saved_r[retired_chan_r[CH_W-1:0]]));

  a_retired_open :
  assert property (@(posedge i_clk) !i_rst_n || (o_retired_open == open_expected));

  // CONCURRENT FORM
`ifndef FORMAL
  sa_swap_delivers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_swap |=> (o_work_chan == $past(
      i_swap_chan
  )) && (o_work == $past(
      delivered
  )))
  else $error("dh_ctx_props: channel %0d was not given its own context", $past(i_swap_chan));

  sa_fresh_delivers_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_swap && delivered_fresh) |=> (o_work == RESET_CTX))
  else $error("dh_ctx_props: restarted channel %0d not delivered fresh", $past(i_swap_chan));

  sa_work_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (started_r && !i_swap && i_work_we) |=> (o_work == $past(
      i_work_d
  )))
  else $error("dh_ctx_props: working-set write lost");

  sa_swap_retires :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (started_r && i_swap) |=> (o_retired_chan == $past(
      o_work_chan
  )) && (o_retired == $past(
      outgoing
  )))
  else $error("dh_ctx_props: outgoing context not retired");

  sa_retired_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (retired_known_r && !i_swap && i_retired_we) |=> (o_retired == $past(
      i_retired_d
  )))
  else $error("dh_ctx_props: retired-set write lost");

  if (DRAIN_CYCLES > 0) begin : g_drain
    sa_drain_window :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_swap |=> o_retired_open [* DRAIN_CYCLES] ##1 !o_retired_open)
    else $error("dh_ctx_props: drain window is not %0d cycles", DRAIN_CYCLES);
  end else begin : g_no_drain
    sa_no_drain_window :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_retired_open)
    else $error("dh_ctx_props: drain window open without a drain");
  end
`endif

endmodule
