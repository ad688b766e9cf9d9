// Two equalizers at two channels whose tokens and settings differ only on the other channel.
module dh_eq_harness
  import dh_pkg::*;
  import dh_eq_pkg::*;
#(
    parameter int NUM_CHANNELS = 2,
    localparam int CH_W = $clog2(NUM_CHANNELS),
    localparam int LOOP_W = $bits(phase_state_t) + PHASE_RING * INDEX_W + HOLD_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [CH_W-1:0] i_chan,

    input logic [NUM_CHANNELS-1:0] a_restart,
    input mode_t [NUM_CHANNELS-1:0] a_mode,
    input loopctl_t [NUM_CHANNELS-1:0] a_loopctl,
    input tune_t [NUM_CHANNELS-1:0] a_tune,
    input logic a_data_valid,  // content of the token of this cycle, if any
    input logic a_hold,
    input epoch_t a_epoch,
    input cplx_t a_data,

    input logic [NUM_CHANNELS-1:0] b_restart,
    input mode_t [NUM_CHANNELS-1:0] b_mode,
    input loopctl_t [NUM_CHANNELS-1:0] b_loopctl,
    input tune_t [NUM_CHANNELS-1:0] b_tune,
    input logic b_data_valid,
    input logic b_hold,
    input epoch_t b_epoch,
    input cplx_t b_data
);

  // TOKEN TIMING
  // The same slots in both copies. Each channel's samples alternate between
  // on-time and midpoint in each copy.
  logic tok_valid;
  beat_hdr_t hdr;
  logic [CH_W-1:0] slot_chan;

  dh_slot_tokens #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_tokens (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .o_tok_valid(tok_valid),
      .o_hdr      (hdr),
      .o_slot_chan(slot_chan)
  );

  logic [NUM_CHANNELS-1:0] a_on_time_r;
  logic [NUM_CHANNELS-1:0] b_on_time_r;
  tok_t a_tok;
  tok_t b_tok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_on_time_r <= '1;
      b_on_time_r <= '1;
    end else if (tok_valid) begin
      if (a_data_valid) a_on_time_r[slot_chan] <= !a_on_time_r[slot_chan];
      if (b_data_valid) b_on_time_r[slot_chan] <= !b_on_time_r[slot_chan];
    end
  end

  always_comb begin
    a_tok = '0;
    a_tok.hdr = hdr;
    a_tok.hdr.epoch = a_epoch;
    a_tok.data_valid = a_data_valid;
    a_tok.strobe = a_data_valid && a_on_time_r[slot_chan];
    a_tok.hold = a_hold;
    a_tok.data = a_data_valid ? a_data : '0;
    b_tok = '0;
    b_tok.hdr = hdr;
    b_tok.hdr.epoch = b_epoch;
    b_tok.data_valid = b_data_valid;
    b_tok.strobe = b_data_valid && b_on_time_r[slot_chan];
    b_tok.hold = b_hold;
    b_tok.data = b_data_valid ? b_data : '0;
  end

  // COPIES
  logic a_dec_valid;
  dec_t a_dec;
  /* verilator lint_off UNUSEDSIGNAL */
  logic a_lock_valid;
  lock_post_t a_lock;
  logic b_dec_valid;
  dec_t b_dec;
  logic b_lock_valid;
  lock_post_t b_lock;
  /* verilator lint_on UNUSEDSIGNAL */
  logic a_foff_valid;
  chan_t a_foff_chan;
  epoch_t a_foff_epoch;
  logic signed [FOFF_W-1:0] a_foff;
  logic b_foff_valid;
  chan_t b_foff_chan;
  epoch_t b_foff_epoch;
  logic signed [FOFF_W-1:0] b_foff;

  dh_eq #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_eq_a (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_restart   (a_restart),
      .i_mode      (a_mode),
      .i_loopctl   (a_loopctl),
      .i_tok_valid (tok_valid),
      .i_tok       (a_tok),
      .o_dec_valid (a_dec_valid),
      .o_dec       (a_dec),
      .o_foff_valid(a_foff_valid),
      .o_foff_chan (a_foff_chan),
      .o_foff_epoch(a_foff_epoch),
      .o_foff      (a_foff),
      .i_tune      (a_tune),
      .o_lock_valid(a_lock_valid),
      .o_lock      (a_lock)
  );

  dh_eq #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_eq_b (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_restart   (b_restart),
      .i_mode      (b_mode),
      .i_loopctl   (b_loopctl),
      .i_tok_valid (tok_valid),
      .i_tok       (b_tok),
      .o_dec_valid (b_dec_valid),
      .o_dec       (b_dec),
      .o_foff_valid(b_foff_valid),
      .o_foff_chan (b_foff_chan),
      .o_foff_epoch(b_foff_epoch),
      .o_foff      (b_foff),
      .i_tune      (b_tune),
      .o_lock_valid(b_lock_valid),
      .o_lock      (b_lock)
  );

  // PHASE LOOP FIELDS OF THE CONTEXT STORE'S REGISTER SETS
  eq_ctx_t a_work_ctx;
  eq_ctx_t a_retired_ctx;
  eq_ctx_t b_work_ctx;
  eq_ctx_t b_retired_ctx;
  logic [LOOP_W-1:0] a_work;
  logic [LOOP_W-1:0] a_retired;
  logic [LOOP_W-1:0] b_work;
  logic [LOOP_W-1:0] b_retired;

  assign a_work_ctx = u_eq_a.u_ctx.o_work;
  assign a_retired_ctx = u_eq_a.u_ctx.o_retired;
  assign b_work_ctx = u_eq_b.u_ctx.o_work;
  assign b_retired_ctx = u_eq_b.u_ctx.o_retired;
  assign a_work = {
    a_work_ctx.phase, a_work_ctx.phase_index, a_work_ctx.hold_count, a_work_ctx.held
  };
  assign a_retired = {
    a_retired_ctx.phase, a_retired_ctx.phase_index, a_retired_ctx.hold_count, a_retired_ctx.held
  };
  assign b_work = {
    b_work_ctx.phase, b_work_ctx.phase_index, b_work_ctx.hold_count, b_work_ctx.held
  };
  assign b_retired = {
    b_retired_ctx.phase, b_retired_ctx.phase_index, b_retired_ctx.hold_count, b_retired_ctx.held
  };

  dh_eq_phase_iso_props #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_iso_props (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_chan        (i_chan),
      .i_swap        (u_eq_a.u_ctx.i_swap),
      .a_foff_valid  (a_foff_valid),
      .a_foff_chan   (a_foff_chan),
      .a_foff_epoch  (a_foff_epoch),
      .a_foff        (a_foff),
      .a_work_chan   (u_eq_a.u_ctx.o_work_chan),
      .a_work        (a_work),
      .a_retired_chan(u_eq_a.u_ctx.o_retired_chan),
      .a_retired_open(u_eq_a.u_ctx.o_retired_open),
      .a_retired     (a_retired),
      .b_foff_valid  (b_foff_valid),
      .b_foff_chan   (b_foff_chan),
      .b_foff_epoch  (b_foff_epoch),
      .b_foff        (b_foff),
      .b_work_chan   (u_eq_b.u_ctx.o_work_chan),
      .b_work        (b_work),
      .b_retired_chan(u_eq_b.u_ctx.o_retired_chan),
      .b_retired_open(u_eq_b.u_ctx.o_retired_open),
      .b_retired     (b_retired)
  );

  // Copy A's writes of each symbol
  dh_eq_write_props #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_write_props (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_restart     (a_restart),
      .i_dec_valid   (a_dec_valid),
      .i_dec_chan    (a_dec.chan),
      .i_work_chan   (u_eq_a.u_ctx.o_work_chan),
      .i_work_we     (u_eq_a.u_ctx.i_work_we),
      .i_retired_chan(u_eq_a.u_ctx.o_retired_chan),
      .i_retired_open(u_eq_a.u_ctx.o_retired_open),
      .i_retired_we  (u_eq_a.u_ctx.i_retired_we)
  );

  // INPUT RULES
  // Both copies see the same restarts, settings and token content of the
  // tracked channel. The proof cuts the phase detector's outputs (error and
  // lock input) free in both copies and takes them equal for the tracked
  // channel's symbols, which stands for the isolation of the filter, rotator
  // and slicer ahead of it. The simulation runs the whole stage.
`ifdef FORMAL
  logic past_valid_r = 1'b0;
  logic [CH_W-1:0] chan_r;
  logic a_loop_own;
  logic b_loop_own;

  assign a_loop_own = u_eq_a.loop_valid && (u_eq_a.u_phase.i_desc.chan == chan_t'(i_chan));
  assign b_loop_own = u_eq_b.loop_valid && (u_eq_b.u_phase.i_desc.chan == chan_t'(i_chan));

  always_ff @(posedge i_clk) begin
    past_valid_r <= 1'b1;
    chan_r <= i_chan;
  end

  always_comb begin
    if (!past_valid_r) assume (!i_rst_n);
    if (past_valid_r) assume (i_chan == chan_r);
    assume (a_restart[i_chan] == b_restart[i_chan]);
    assume (a_mode[i_chan] == b_mode[i_chan]);
    assume (a_loopctl[i_chan] == b_loopctl[i_chan]);
    assume (a_tune[i_chan] == b_tune[i_chan]);
    if (slot_chan == i_chan) begin
      assume (a_data_valid == b_data_valid);
      assume (a_hold == b_hold);
      assume (a_epoch == b_epoch);
      assume (a_data == b_data);
    end
    if (a_loop_own && b_loop_own) begin
      assume (u_eq_a.loop_err == u_eq_b.loop_err);
      assume (u_eq_a.loop_lock == u_eq_b.loop_lock);
    end
  end
`endif

endmodule
