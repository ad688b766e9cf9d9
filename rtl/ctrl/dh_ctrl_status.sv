// Sticky status, interrupt enables, lock state and AGC gain per channel.
module dh_ctrl_status
  import dh_pkg::*;
  import dh_ctrl_pkg::*;
#(
    parameter int NUM_CHANNELS = 8,
    localparam int CH_W = $clog2(NUM_CHANNELS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input reg_write_t i_write,

    // EVENTS
    input logic  [NUM_COUNTERS-1:0]                  i_event_valid,
    input chan_t [NUM_COUNTERS-1:0]                  i_event_chan,
    input logic  [NUM_CHANNELS-1:0]                  i_saturated,
    input logic  [NUM_CHANNELS-1:0]                  i_config_error,
    input logic  [NUM_CHANNELS-1:0]                  i_auto_restart,
    input logic  [NUM_CHANNELS-1:0]                  i_auto_los,
    input logic                                      i_capture_end,
    input logic  [        CH_W-1:0]                  i_capture_chan,
    input logic                                      i_clamp_valid,
    input chan_t                                     i_clamp_chan,
    input logic                                      i_reload_valid,
    input chan_t                                     i_reload_chan,
    input logic                                      i_gain_valid,
    input chan_t                                     i_gain_chan,
    input logic  [            15:0]                  i_gain,
    input lock_t [NUM_CHANNELS-1:0]                  i_lock,
    input logic  [NUM_CHANNELS-1:0][SEQ_STATE_W-1:0] i_seq_state,
    input logic  [NUM_CHANNELS-1:0]                  i_los_wait,

    // REGISTERS
    output logic  [NUM_CHANNELS-1:0][   STATUS_W-1:0] o_status,
    output logic  [NUM_CHANNELS-1:0][   STATUS_W-1:0] o_irq_enable,
    output lock_t [NUM_CHANNELS-1:0]                  o_lock,
    output logic  [NUM_CHANNELS-1:0][SEQ_STATE_W-1:0] o_seq_state,
    output logic  [NUM_CHANNELS-1:0]                  o_los_wait,
    output logic  [NUM_CHANNELS-1:0][           15:0] o_agc_gain,
    output logic  [NUM_CHANNELS-1:0][           15:0] o_reloads,
    output logic  [NUM_CHANNELS-1:0]                  o_pending,
    output logic                                      o_irq
);

  // EVENT INPUT STAGE
  logic                                      clamp_valid_r;
  logic  [        CH_W-1:0]                  clamp_chan_r;
  logic                                      gain_valid_r;
  logic  [        CH_W-1:0]                  gain_chan_r;
  logic  [            15:0]                  gain_r;
  lock_t [NUM_CHANNELS-1:0]                  lock_r;
  lock_t [NUM_CHANNELS-1:0]                  lock_prev_r;
  logic  [NUM_CHANNELS-1:0][SEQ_STATE_W-1:0] seq_state_r;
  logic  [NUM_CHANNELS-1:0]                  los_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clamp_valid_r <= 1'b0;
      gain_valid_r  <= 1'b0;
      lock_r        <= '0;
      lock_prev_r   <= '0;
      seq_state_r   <= '0;
      los_wait_r    <= '0;
    end else begin
      clamp_valid_r <= i_clamp_valid;
      gain_valid_r  <= i_gain_valid;
      lock_r        <= i_lock;
      lock_prev_r   <= lock_r;
      seq_state_r   <= i_seq_state;
      los_wait_r    <= i_los_wait;
    end
  end

  always_ff @(posedge i_clk) begin
    clamp_chan_r <= i_clamp_chan[CH_W-1:0];
    gain_chan_r  <= i_gain_chan[CH_W-1:0];
    gain_r       <= i_gain;
  end

  // TIMING RELOADS
  logic            reload_r;
  logic [CH_W-1:0] reload_chan_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reload_r <= 1'b0;
    end else begin
      reload_r <= i_reload_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    reload_chan_r <= i_reload_chan[CH_W-1:0];
  end

  // The count saturates and is cleared only by the block reset.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_reloads <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (reload_r && reload_chan_r == CH_W'(c) && o_reloads[c] != '1) begin
          o_reloads[c] <= o_reloads[c] + 1'b1;
        end
      end
    end
  end

  // STATUS SET AND CLEAR
  logic [NUM_CHANNELS-1:0][STATUS_W-1:0] status_r;
  logic [NUM_CHANNELS-1:0][STATUS_W-1:0] irq_enable_r;
  logic [NUM_CHANNELS-1:0][STATUS_W-1:0] status_set;
  logic [NUM_CHANNELS-1:0][STATUS_W-1:0] status_clear;
  logic [NUM_CHANNELS-1:0]               write_chan;
  logic [    STATUS_W-1:0]               write_bits;

  assign write_bits = i_write.data & lane_mask(i_write.strobe) & STATUS_MASK;

  function automatic logic event_hit(logic valid, logic [CH_W-1:0] chan, logic [CH_W-1:0] index);
    return valid && (chan == index);
  endfunction

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      logic [LOCK_W-1:0] now;
      logic [LOCK_W-1:0] was;
      now = lock_r[c];
      was = lock_prev_r[c];

      status_set[c] = '0;
      status_set[c][ST_IN_DROP] =
          event_hit(i_event_valid[CNT_IN_DROPS], i_event_chan[CNT_IN_DROPS][CH_W-1:0], CH_W'(c));
      status_set[c][ST_FIFO_ERR] = event_hit(i_event_valid[CNT_FIFO_ERRORS],
                                             i_event_chan[CNT_FIFO_ERRORS][CH_W-1:0], CH_W'(c));
      status_set[c][ST_NCO_CLAMP] = clamp_valid_r && (clamp_chan_r == CH_W'(c));
      status_set[c][ST_CONFIG_ERR] = i_config_error[c];
      status_set[c][ST_RING_DROP] = event_hit(i_event_valid[CNT_RING_DROPS],
                                              i_event_chan[CNT_RING_DROPS][CH_W-1:0], CH_W'(c));
      status_set[c][ST_RS_FAIL] = event_hit(i_event_valid[CNT_UNCORR_PKTS],
                                            i_event_chan[CNT_UNCORR_PKTS][CH_W-1:0], CH_W'(c));
      status_set[c][ST_FRAME_LOCK_FALL] = was[LOCK_FRAME] && !now[LOCK_FRAME];
      status_set[c][ST_TS_LOCK_FALL] = was[LOCK_TS] && !now[LOCK_TS];
      for (int k = 0; k < LOCK_W; k++) begin
        status_set[c][ST_LOCK_RISE+k] = !was[k] && now[k];
      end
      for (int k = 0; k < LOCK_FRAME; k++) begin
        status_set[c][ST_LOCK_FALL+k] = was[k] && !now[k];
      end
      status_set[c][ST_AUTO_RESTART] = i_auto_restart[c];
      status_set[c][ST_LOS] = i_auto_los[c];
      status_set[c][ST_TIMING_RELOAD] = reload_r && (reload_chan_r == CH_W'(c));
      status_set[c][ST_CAPTURE_DONE] = i_capture_end && (i_capture_chan == CH_W'(c));
      status_set[c][ST_CNT_SAT] = i_saturated[c];
      status_set[c][ST_DEINT_LOST] = event_hit(i_event_valid[CNT_DEINT_LOST],
                                               i_event_chan[CNT_DEINT_LOST][CH_W-1:0], CH_W'(c));

      write_chan[c] = i_write.valid && (i_write.chan[CH_W-1:0] == CH_W'(c));
      status_clear[c] = (write_chan[c] && i_write.sel == WR_STATUS) ? write_bits : '0;
      o_pending[c] = |(status_r[c] & irq_enable_r[c]);
    end
  end

  // Lanes with a low strobe keep their enables.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      status_r     <= '0;
      irq_enable_r <= '0;
      o_agc_gain   <= '0;
      o_irq        <= 1'b0;
    end else begin
      o_irq <= |o_pending;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        status_r[c] <= (status_r[c] & ~status_clear[c]) | status_set[c];
        if (write_chan[c] && i_write.sel == WR_IRQ_ENABLE) begin
          irq_enable_r[c] <= merge_lanes(irq_enable_r[c], i_write.data, i_write.strobe) &
              STATUS_MASK;
        end
        if (gain_valid_r && gain_chan_r == CH_W'(c)) begin
          o_agc_gain[c] <= gain_r;
        end
      end
    end
  end

  assign o_status     = status_r;
  assign o_irq_enable = irq_enable_r;
  assign o_lock       = lock_r;
  assign o_seq_state  = seq_state_r;
  assign o_los_wait   = los_wait_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_status_in_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((status_r[0] | irq_enable_r[0]) & ~STATUS_MASK) == '0);

  a_event_beats_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && (status_set[0] != '0) |=> (status_r[0] & $past(
      status_set[0]
  )) == $past(
      status_set[0]
  ));

  a_irq_follows_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n |=> o_irq == $past(|o_pending));

  a_event_chan_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_clamp_valid -> 4'(i_clamp_chan) < 4'(NUM_CHANNELS)) &&
      (i_reload_valid -> 4'(i_reload_chan) < 4'(NUM_CHANNELS)) &&
      (i_gain_valid -> 4'(i_gain_chan) < 4'(NUM_CHANNELS)));
`endif

endmodule
