// Equalizer lock detector on the averaged decision error power of each slot.
module dh_eq_lock
  import dh_pkg::*;
  import dh_eq_pkg::*;
#(
    parameter  int NUM_CHANNELS = 8,
    localparam int CH_W         = $clog2(NUM_CHANNELS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // CONTEXT STORE
    input logic                 i_swap,
    input epoch_t               i_swap_epoch,      // epoch of the slot that starts
    input logic                 i_retired_open,
    input chan_t                i_retired_chan,
    input logic   [POWER_W-1:0] i_retired_power,   // average error power of the retired set
    input logic                 i_retired_lms,     // the retired slot ran in LMS
    input logic                 i_retired_run,     // and its phase loop ran
    input logic                 i_retired_narrow,  // phase loop gear of the retired set
    input logic                 i_retired_trial,   // and the narrow gear in its trial
    input logic                 i_retired_held,    // the retired slot held a level-step symbol

    // ORDERS AND THRESHOLDS
    /* verilator lint_off UNUSEDSIGNAL */
    input mode_t [NUM_CHANNELS-1:0] i_mode,
    input tune_t [NUM_CHANNELS-1:0] i_tune,
    /* verilator lint_on UNUSEDSIGNAL */

    // POST
    output logic       o_lock_valid,
    output lock_post_t o_lock
);

  // SLOT EPOCHS
  epoch_t slot_epoch_r;
  logic   slot_valid_r;
  epoch_t retired_epoch_r;
  logic   retired_valid_r;
  logic   open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r    <= 1'b0;
      retired_valid_r <= 1'b0;
      open_r          <= 1'b0;
    end else begin
      open_r <= i_retired_open;
      if (i_swap) begin
        slot_valid_r    <= 1'b1;
        retired_valid_r <= slot_valid_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_swap) begin
      slot_epoch_r    <= i_swap_epoch;
      retired_epoch_r <= slot_epoch_r;
    end
  end

  // WEIGHTED FIGURE
  // The retired set is final once its drain window has closed, and it is
  // read in the next cycle, before the prefetch replaces it. The figure is
  // weighted by order before the compare, so that one pair of thresholds
  // parts a locked constellation from a rotating one at every order. Before
  // LMS a good verdict also needs the phase loop's narrow gear past its
  // trial, and a slot with held symbols posts neither. In LMS a phase loop
  // that has fallen back to the wide gear posts bad, so the equalizer returns
  // to constant modulus instead of waiting on a figure that stays just under
  // the exit threshold.
  logic                   post;
  logic  [      CH_W-1:0] index;
  logic                   weigh_r;
  chan_t                  weigh_chan_r;
  logic  [WEIGHTED_W-1:0] weighted_r;
  logic                   judged_r;  // narrow gear past its trial, or LMS without the phase loop
  logic                   held_r;
  logic                   lost_r;  // phase loop back in the wide gear during LMS

  assign post  = open_r && !i_retired_open && retired_valid_r;
  assign index = i_retired_chan[CH_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      weigh_r <= 1'b0;
    end else begin
      weigh_r <= post;
    end
  end

  always_ff @(posedge i_clk) begin
    if (post) begin
      weigh_chan_r <= i_retired_chan;
      weighted_r   <= weigh_figure(i_retired_power, i_mode[index].order);
      judged_r     <= (i_retired_narrow && !i_retired_trial) || (i_retired_lms && !i_retired_run);
      lost_r       <= i_retired_lms && i_retired_run && !i_retired_narrow;
      held_r       <= i_retired_held;
    end
  end

  // POST
  // A figure above the exit threshold is bad even when software has set the
  // entry threshold above it, so a post is never both good and bad.
  logic [CH_W-1:0] weigh_index;
  logic            post_bad;
  logic            post_good;

  assign weigh_index = weigh_chan_r[CH_W-1:0];
  assign post_bad = (weighted_r > WEIGHTED_W'(i_tune[weigh_index].eq_exit) || lost_r) && !held_r;
  assign post_good = weighted_r < WEIGHTED_W'(i_tune[weigh_index].eq_enter) && judged_r && !held_r
      && !post_bad;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_lock_valid <= 1'b0;
    end else begin
      o_lock_valid <= weigh_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (weigh_r) begin
      o_lock.chan  <= weigh_chan_r;
      o_lock.epoch <= retired_epoch_r;
      o_lock.good  <= post_good;
      o_lock.bad   <= post_bad;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_post_per_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_lock_valid |=> !o_lock_valid [* SLOT_CYCLES - 1])
  else $error("dh_eq_lock: two posts within one slot");

  a_one_verdict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lock_valid |-> !(o_lock.good && o_lock.bad))
  else $error("dh_eq_lock: a post both good and bad");

  a_post_after_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) post |-> !i_swap ##1 !i_swap)
  else $error("dh_eq_lock: a swap before the post of the retired set");
`endif

endmodule
