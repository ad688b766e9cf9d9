// One equalizer in slot order from reset, with checks on the descriptors that the phase loop reads a cycle late.
module dh_eq_phase_proof
  import dh_pkg::*;
  import dh_eq_pkg::*;
#(
    parameter int NUM_CHANNELS = 2,
    localparam int CH_W = $clog2(NUM_CHANNELS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic     [NUM_CHANNELS-1:0] i_restart,
    input mode_t    [NUM_CHANNELS-1:0] i_mode,
    input loopctl_t [NUM_CHANNELS-1:0] i_loopctl,
    input tune_t    [NUM_CHANNELS-1:0] i_tune,
    input logic                        i_data_valid,
    input logic                        i_strobe,
    input logic                        i_hold,
    input epoch_t                      i_epoch,
    input cplx_t                       i_data
);

  // TOKENS
  logic tok_valid;
  beat_hdr_t hdr;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CH_W-1:0] slot_chan;
  /* verilator lint_on UNUSEDSIGNAL */
  tok_t tok;

  dh_slot_tokens #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_tokens (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .o_tok_valid(tok_valid),
      .o_hdr      (hdr),
      .o_slot_chan(slot_chan)
  );

  always_comb begin
    tok = '0;
    tok.hdr = hdr;
    tok.hdr.epoch = i_epoch;
    tok.data_valid = i_data_valid;
    tok.strobe = i_data_valid && i_strobe;
    tok.hold = i_hold;
    tok.data = i_data_valid ? i_data : '0;
  end

  // EQUALIZER
  /* verilator lint_off UNUSEDSIGNAL */
  logic dec_valid;
  dec_t dec;
  logic foff_valid;
  chan_t foff_chan;
  epoch_t foff_epoch;
  logic signed [FOFF_W-1:0] foff;
  logic lock_valid;
  lock_post_t lock;
  lock_post_t lock_carrier;
  /* verilator lint_on UNUSEDSIGNAL */

  dh_eq #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_eq (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_restart     (i_restart),
      .i_mode        (i_mode),
      .i_loopctl     (i_loopctl),
      .i_tok_valid   (tok_valid),
      .i_tok         (tok),
      .o_dec_valid   (dec_valid),
      .o_dec         (dec),
      .o_foff_valid  (foff_valid),
      .o_foff_chan   (foff_chan),
      .o_foff_epoch  (foff_epoch),
      .o_foff        (foff),
      .i_tune        (i_tune),
      .o_lock_valid  (lock_valid),
      .o_lock        (lock),
      .o_lock_carrier(lock_carrier)
  );

  // PROPERTIES
  // EPOCH: in every cycle that latches the offload post's epoch, the phase
  // loop's stages 1 and 2 hold the same epoch. RUN: in every cycle of the
  // frequency update, stages 2 and 3 hold the same run flag. MEAN: in every
  // cycle that reads the means of |q|^2, the state views of cycles 0 and 1
  // hold the same means. SETTLE: in every cycle of the frequency update, the
  // state views of cycles 1 and 2 hold the same settle count. A REACH build
  // asserts instead that such a cycle with a nonzero value never comes, which
  // must fail.
`ifdef FORMAL
  logic past_valid_r = 1'b0;
  logic check;

  always_ff @(posedge i_clk) past_valid_r <= 1'b1;

  always_comb begin
    if (!past_valid_r) assume (!i_rst_n);
  end

`ifdef MEAN
`ifdef REACH
  assign check = !(u_eq.u_phase.valid_r[2] && u_eq.u_phase.i_state[1].ring_mean != '0);
`else
  assign check = !u_eq.u_phase.valid_r[2] ||
      u_eq.u_phase.i_state[0].ring_mean == u_eq.u_phase.i_state[1].ring_mean;
`endif
`elsif SETTLE
`ifdef REACH
  assign check = !(u_eq.u_phase.valid_r[3] && u_eq.u_phase.i_state[2].settle != '0);
`else
  assign check = !u_eq.u_phase.valid_r[3] ||
      u_eq.u_phase.i_state[1].settle == u_eq.u_phase.i_state[2].settle;
`endif
`elsif EPOCH
`ifdef REACH
  assign check = !(u_eq.u_phase.valid_r[2] && u_eq.u_phase.desc_r[2].epoch != '0);
`else
  assign check = !u_eq.u_phase.valid_r[2] ||
      u_eq.u_phase.desc_r[1].epoch == u_eq.u_phase.desc_r[2].epoch;
`endif
`else
`ifdef REACH
  assign check = !(u_eq.u_phase.valid_r[3] && u_eq.u_phase.set_r[3].run);
`else
  assign check = !u_eq.u_phase.valid_r[3] || u_eq.u_phase.set_r[2].run == u_eq.u_phase.set_r[3].run;
`endif
`endif

  always_ff @(posedge i_clk) begin
    if (past_valid_r && i_rst_n) assert (check);
  end
`endif

endmodule
