// Isolation of one channel's phase loop, offload posts and level-step hold between two equalizers.
module dh_eq_phase_iso_props
  import dh_pkg::*;
  import dh_eq_pkg::*;
#(
    parameter int NUM_CHANNELS = 2,
    localparam int CH_W = $clog2(NUM_CHANNELS),
    localparam int LOOP_W = $bits(phase_state_t) + PHASE_RING * INDEX_W + HOLD_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [CH_W-1:0] i_chan,  // channel whose input both copies share
    input logic i_swap,  // context swap, at the same time in both copies
    input logic a_foff_valid,
    input chan_t a_foff_chan,
    input epoch_t a_foff_epoch,
    input logic signed [FOFF_W-1:0] a_foff,
    input chan_t a_work_chan,
    input logic [LOOP_W-1:0] a_work,  // phase loop, rotator ring, hold count and held flag
    input chan_t a_retired_chan,
    input logic a_retired_open,
    input logic [LOOP_W-1:0] a_retired,
    input logic b_foff_valid,
    input chan_t b_foff_chan,
    input epoch_t b_foff_epoch,
    input logic signed [FOFF_W-1:0] b_foff,
    input chan_t b_work_chan,
    input logic [LOOP_W-1:0] b_work,
    input chan_t b_retired_chan,
    input logic b_retired_open,
    input logic [LOOP_W-1:0] b_retired
);

  logic a_own_post;
  logic b_own_post;
  logic a_own_work;
  logic a_own_retired;

  // The working set holds a context from the cycle after the first swap
  // after reset, and the retired set from the second swap on.
  logic [1:0] swaps_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) swaps_r <= '0;
    else if (i_swap && (swaps_r != 2'd2)) swaps_r <= swaps_r + 1'b1;
  end

  assign a_own_post = a_foff_valid && (a_foff_chan == chan_t'(i_chan));
  assign b_own_post = b_foff_valid && (b_foff_chan == chan_t'(i_chan));
  assign a_own_work = (swaps_r != '0) && (a_work_chan == chan_t'(i_chan));
  assign a_own_retired = (swaps_r == 2'd2) && a_retired_open && (a_retired_chan == chan_t'(i_chan));

  // PROPERTIES OF ONE EXPRESSION
  // The slots of both copies come at the same times, so a register set that
  // holds the tracked channel in one copy holds it in the other.
  a_sets_aligned :
  assert property (@(posedge i_clk)
    !i_rst_n || ((a_work_chan == b_work_chan) && (a_retired_chan == b_retired_chan) && (a_retired_open == b_retired_open)));

  a_posts_equal :
  assert property (@(posedge i_clk)
    !i_rst_n || ((a_own_post == b_own_post) && (!a_own_post || ((a_foff == b_foff) && (a_foff_epoch == b_foff_epoch)))));

  a_working_loop_equal :
  assert property (@(posedge i_clk) !(i_rst_n && a_own_work) || (a_work == b_work));

  a_retired_loop_equal :
  assert property (@(posedge i_clk) !(i_rst_n && a_own_retired) || (a_retired == b_retired));

  // CONCURRENT FORM
`ifndef FORMAL
  sa_posts_equal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    a_own_post |-> b_own_post && (b_foff == a_foff) && (b_foff_epoch == a_foff_epoch))
  else
    $error("dh_eq_phase_iso_props: channel %0d offload post depends on the other channel", i_chan);

  sa_working_loop_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) a_own_work && $changed(
      a_work
  ) |-> (b_work_chan == a_work_chan) && (b_work == a_work))
  else $error("dh_eq_phase_iso_props: channel %0d phase loop depends on the other channel", i_chan);

  sa_retired_loop_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    a_own_retired |-> b_retired_open && (b_retired_chan == a_retired_chan) && (b_retired == a_retired))
  else
    $error(
        "dh_eq_phase_iso_props: channel %0d retired phase loop depends on the other channel", i_chan
    );
`endif

endmodule
