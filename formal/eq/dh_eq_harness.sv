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

  // SHARED INPUTS
  // Each channel's samples alternate between on-time and midpoint in each
  // copy.
  localparam int SET_W = 1 + $bits(mode_t) + $bits(loopctl_t) + $bits(tune_t);

  logic tok_valid;
  logic [CH_W-1:0] slot_chan;  // read by the simulation testbench
  tok_t a_tok;
  tok_t b_tok;
  logic [NUM_CHANNELS-1:0][SET_W-1:0] a_set;
  logic [NUM_CHANNELS-1:0][SET_W-1:0] b_set;

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      a_set[c] = {a_restart[c], a_mode[c], a_loopctl[c], a_tune[c]};
      b_set[c] = {b_restart[c], b_mode[c], b_loopctl[c], b_tune[c]};
    end
  end

  dh_iso_harness #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .SET_W       (SET_W),
      .POSTS       (1),
      .POST_W      (1),
      .STROBE      (2)
  ) u_inputs (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_chan      (i_chan),
      .a_set       (a_set),
      .b_set       (b_set),
      .a_post_valid(1'b0),
      .a_post_chan ('0),
      .a_post      (1'b0),
      .b_post_valid(1'b0),
      .b_post_chan ('0),
      .b_post      (1'b0),
      .a_data_valid(a_data_valid),
      .a_strobe    (1'b0),
      .a_hold      (a_hold),
      .a_epoch     (a_epoch),
      .a_data      (a_data),
      .b_data_valid(b_data_valid),
      .b_strobe    (1'b0),
      .b_hold      (b_hold),
      .b_epoch     (b_epoch),
      .b_data      (b_data),
      .o_tok_valid (tok_valid),
      .o_slot_chan (slot_chan),
      .o_a_tok     (a_tok),
      .o_b_tok     (b_tok)
  );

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

  // Copy A's reads of its context store. The beat's cycle 2 starts a
  // symbol's sweep from the working set. From then on the symbol carries
  // its channel in its descriptor, and each stage that reads the context
  // takes the working or, after a swap, the retired set.
  dh_ctx_read_props #(
      .READS (1),
      .DELAYS(8'd2)
  ) u_read_props (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_tok_valid   (tok_valid),
      .i_tok_chan    (a_tok.hdr.chan),
      .i_work_read   (u_eq_a.go || u_eq_a.line_we),
      .i_retired_read(1'b0),
      .i_work_we     (1'b0),
      .i_retired_we  (1'b0),
      .i_work_chan   (u_eq_a.u_ctx.o_work_chan),
      .i_retired_chan(u_eq_a.u_ctx.o_retired_chan),
      .i_retired_open(u_eq_a.u_ctx.o_retired_open)
  );

  localparam int READ_STAGES = 11;
  // sweep (0), late taps and feedback (5, 8), lane sum (9), newest terms
  // (10), feedback write (11), phase loop and gain (18 to 22)
  localparam logic [8*READ_STAGES-1:0] READ_STAGE = {
    8'd22, 8'd21, 8'd20, 8'd19, 8'd18, 8'd11, 8'd10, 8'd9, 8'd8, 8'd5, 8'd0
  };

  logic  [READ_STAGES-1:0] a_sym_valid;
  logic  [READ_STAGES-1:0] a_sym_retired;
  chan_t [READ_STAGES-1:0] a_sym_chan;

  always_comb begin
    a_sym_valid[0]   = u_eq_a.sweep_active_r;
    a_sym_retired[0] = u_eq_a.sweep_retired_r;
    a_sym_chan[0]    = u_eq_a.sweep_desc_r.chan;
    for (int r = 1; r < READ_STAGES; r++) begin
      a_sym_valid[r]   = u_eq_a.stage_valid_r[READ_STAGE[8*r+:8]];
      a_sym_retired[r] = u_eq_a.stage_retired_r[READ_STAGE[8*r+:8]];
      a_sym_chan[r]    = u_eq_a.stage_desc_r[READ_STAGE[8*r+:8]].chan;
    end
  end

  for (genvar r = 0; r < READ_STAGES; r++) begin : g_sym_read
    dh_ctx_read_props #(
        .READS  (1),
        .HISTORY(2),
        .DELAYS (8'd0)
    ) u_read_props (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_tok_valid   (a_sym_valid[r]),
        .i_tok_chan    (a_sym_chan[r]),
        .i_work_read   (a_sym_valid[r] && !a_sym_retired[r]),
        .i_retired_read(a_sym_valid[r] && a_sym_retired[r]),
        .i_work_we     (1'b0),
        .i_retired_we  (1'b0),
        .i_work_chan   (u_eq_a.u_ctx.o_work_chan),
        .i_retired_chan(u_eq_a.u_ctx.o_retired_chan),
        .i_retired_open(u_eq_a.u_ctx.o_retired_open)
    );
  end

  // DETECTOR CUT
  // The proof cuts the phase detector's outputs (error and lock input) free
  // in both copies and takes them equal for the tracked channel's symbols,
  // which stands for the isolation of the filter, rotator and slicer ahead
  // of it. The level detector's trigger, which sets the hold count four
  // symbols later, is taken equal in the same way. The simulation runs the
  // whole stage.
`ifdef FORMAL
  logic a_loop_own;
  logic b_loop_own;
  logic a_level_own;
  logic b_level_own;

  assign a_loop_own  = u_eq_a.loop_valid && (u_eq_a.u_phase.i_desc.chan == chan_t'(i_chan));
  assign b_loop_own  = u_eq_b.loop_valid && (u_eq_b.u_phase.i_desc.chan == chan_t'(i_chan));
  assign a_level_own = u_eq_a.level_valid && (u_eq_a.err_desc.chan == chan_t'(i_chan));
  assign b_level_own = u_eq_b.level_valid && (u_eq_b.err_desc.chan == chan_t'(i_chan));

  always_comb begin
    if (a_loop_own && b_loop_own) begin
      assume (u_eq_a.loop_err == u_eq_b.loop_err);
      assume (u_eq_a.loop_lock == u_eq_b.loop_lock);
    end
    if (a_level_own && b_level_own) begin
      assume (u_eq_a.level_fire == u_eq_b.level_fire);
    end
  end
`endif

endmodule
