// Sequencer state changes and automatic restart requests handed to software.
module dh_tb_seq_probe
  import dh_pkg::*;
#(
    parameter int NUM_CHANNELS = 8
) (
    input logic                                               i_clk,
    input logic                                               i_rst_n,
    input longint                                             i_cycle,
    input logic           [NUM_CHANNELS-1:0][SEQ_STATE_W-1:0] i_state,
    input lock_t          [NUM_CHANNELS-1:0]                  i_lock,
    input logic           [NUM_CHANNELS-1:0]                  i_restart_req,
    input restart_cause_e [NUM_CHANNELS-1:0]                  i_restart_cause
);

  import "DPI-C" function void dh_seq_probe_present();
  import "DPI-C" function void dh_seq_step(
    input int chan,
    input int from_state,
    input int to_state,
    input int cycle,
    input int lock_now,
    input int lock_before,
    input int lock_two_before
  );
  import "DPI-C" function void dh_seq_request(
    input int chan,
    input int cause,
    input int cycle
  );

  initial dh_seq_probe_present();

  logic  [NUM_CHANNELS-1:0][SEQ_STATE_W-1:0] state_r;
  lock_t [NUM_CHANNELS-1:0]                  lock_r;
  lock_t [NUM_CHANNELS-1:0]                  lock_rr;

  always @(posedge i_clk) begin
    state_r <= i_state;
    lock_r  <= i_lock;
    lock_rr <= lock_r;
    if (i_rst_n) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (i_state[c] != state_r[c])
          dh_seq_step(c, int'(state_r[c]), int'(i_state[c]), int'(i_cycle), int'(i_lock[c]),
                      int'(lock_r[c]), int'(lock_rr[c]));
        if (i_restart_req[c]) dh_seq_request(c, int'(i_restart_cause[c]), int'(i_cycle));
      end
    end
  end

endmodule

bind dh_tb dh_tb_seq_probe #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_seq_probe (
    .i_clk          (clk),
    .i_rst_n        (rst_n),
    .i_cycle        (cycle),
    .i_state        (u_dut.seq_state),
    .i_lock         (u_dut.chan_lock),
    .i_restart_req  (u_dut.auto_restart),
    .i_restart_cause(u_dut.auto_cause)
);
