// Per-channel acquisition sequencer with lock detectors and automatic restart.
module dh_seq
  import dh_pkg::*;
#(
    parameter int NUM_CHANNELS = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // CHANNEL CONTROL
    input logic     [NUM_CHANNELS-1:0] i_enable,
    input logic     [NUM_CHANNELS-1:0] i_restart,
    /* verilator lint_off UNUSEDSIGNAL */
    input mode_t    [NUM_CHANNELS-1:0] i_mode,
    input tune_t    [NUM_CHANNELS-1:0] i_tune,
    input logic     [NUM_CHANNELS-1:0] i_override,
    /* verilator lint_on UNUSEDSIGNAL */
    input loopctl_t [NUM_CHANNELS-1:0] i_loopctl_sw,

    // LOCK DETECTORS
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                          i_agc_valid,
    input lock_post_t                    i_agc,
    input logic                          i_timing_valid,
    input lock_post_t                    i_timing,
    input logic                          i_carrier_valid,
    input lock_post_t                    i_carrier,
    input logic                          i_eq_valid,
    input lock_post_t                    i_eq,
    input logic       [NUM_CHANNELS-1:0] i_frame_lock,
    input logic                          i_pkt_valid,
    input chan_t                         i_pkt_chan,
    /* verilator lint_on UNUSEDSIGNAL */

    // LOOP CONTROLS, LOCK STATE AND RESTART
    output loopctl_t       [NUM_CHANNELS-1:0]                  o_loopctl,
    output lock_t          [NUM_CHANNELS-1:0]                  o_lock,
    output logic           [NUM_CHANNELS-1:0][SEQ_STATE_W-1:0] o_state,
    output logic           [NUM_CHANNELS-1:0]                  o_restart_req,
    output restart_cause_e [NUM_CHANNELS-1:0]                  o_restart_cause
);

  // INTERFACE STAND-IN
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      o_loopctl[c] = i_loopctl_sw[c];
      o_lock[c] = '0;
      o_lock[c].frame = i_frame_lock[c];
      o_state[c] = '0;
      o_restart_req[c] = 1'b0;
      o_restart_cause[c] = CAUSE_LOS;
    end
  end

  // i_enable and i_restart are read once the sequencer is built.
  logic unused_control;
  assign unused_control = ^{i_clk, i_rst_n, i_enable, i_restart};

endmodule
