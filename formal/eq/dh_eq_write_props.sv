// Every symbol's decision, error and phase-loop writes land in the register set of its own channel.
module dh_eq_write_props
  import dh_pkg::*;
#(
    parameter int NUM_CHANNELS = 2
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic  [NUM_CHANNELS-1:0] i_restart,
    input logic                     i_dec_valid,
    input chan_t                    i_dec_chan,
    input chan_t                    i_work_chan,
    input logic                     i_work_we,
    input chan_t                    i_retired_chan,
    input logic                     i_retired_open,
    input logic                     i_retired_we
);

  // The decision leaves at S + 15 and is written to the ring then, the errors
  // at S + 21 and the phase loop at S + 22. A restart of the symbol's channel
  // after its sweep began (S - 1) cancels its writes.
  localparam int ERR_DELAY = 6;
  localparam int LOOP_DELAY = 7;
  localparam int SWEEP_CYCLES = 16;  // from S - 1 to S + 15
  localparam int QUIET_W = 6;

  logic [LOOP_DELAY:0] dec_valid_r;
  chan_t [LOOP_DELAY:0] dec_chan_r;
  logic [NUM_CHANNELS-1:0][QUIET_W-1:0] quiet_r;  // cycles since the channel's last restart

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_valid_r <= '0;
      dec_chan_r  <= '0;
      quiet_r     <= '0;
    end else begin
      dec_valid_r <= {dec_valid_r[LOOP_DELAY-1:0], i_dec_valid};
      dec_chan_r  <= {dec_chan_r[LOOP_DELAY-1:0], i_dec_chan};
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (i_restart[c]) quiet_r[c] <= '0;
        else if (quiet_r[c] != '1) quiet_r[c] <= quiet_r[c] + 1'b1;
      end
    end
  end

  // A symbol whose decision left k cycles ago and whose channel had no
  // restart from its sweep's start up to now must write its own set now
  function automatic logic owed(int k);
    chan_t chan;
    chan = (k == 0) ? i_dec_chan : dec_chan_r[k-1];
    return ((k == 0) ? i_dec_valid : dec_valid_r[k-1]) && !i_restart[chan[$clog2(
        NUM_CHANNELS
    )-1:0]] && (int'(quiet_r[chan[$clog2(
        NUM_CHANNELS
    )-1:0]]) >= SWEEP_CYCLES + k);
  endfunction

  function automatic logic written(int k);
    chan_t chan;
    chan = (k == 0) ? i_dec_chan : dec_chan_r[k-1];
    return (i_work_we && (i_work_chan == chan)) || (i_retired_we && i_retired_open && (i_retired_chan == chan));
  endfunction

  logic dec_owed;
  logic err_owed;
  logic loop_owed;
  logic dec_written;
  logic err_written;
  logic loop_written;

  assign dec_owed = owed(0);
  assign err_owed = owed(ERR_DELAY);
  assign loop_owed = owed(LOOP_DELAY);
  assign dec_written = written(0);
  assign err_written = written(ERR_DELAY);
  assign loop_written = written(LOOP_DELAY);

  // PROPERTIES OF ONE EXPRESSION
  a_decision_written_own :
  assert property (@(posedge i_clk) !(i_rst_n && dec_owed) || dec_written);

  a_errors_written_own :
  assert property (@(posedge i_clk) !(i_rst_n && err_owed) || err_written);

  a_phase_loop_written_own :
  assert property (@(posedge i_clk) !(i_rst_n && loop_owed) || loop_written);

  // CONCURRENT FORM
`ifndef FORMAL
  sa_decision_written_own :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dec_owed |-> dec_written)
  else $error("dh_eq_write_props: decision of channel %0d not written to its own set", i_dec_chan);

  sa_errors_written_own :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) err_owed |-> err_written)
  else
    $error(
        "dh_eq_write_props: errors of channel %0d not written to its own set",
        dec_chan_r[ERR_DELAY-1]
    );

  sa_phase_loop_written_own :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) loop_owed |-> loop_written)
  else
    $error(
        "dh_eq_write_props: phase loop of channel %0d not written to its own set",
        dec_chan_r[LOOP_DELAY-1]
    );
`endif

endmodule
