// Functional coverage of the top-level runs, bound into dh_tb by the coverage build.
module dh_tb_cover
  import dh_pkg::*;
  import dh_seq_pkg::*;
#(
    parameter int NUM_CHANNELS = 8
) (
    input logic                                               i_clk,
    input logic                                               i_rst_n,
    input logic           [NUM_CHANNELS-1:0]                  i_enable,
    input mode_t          [NUM_CHANNELS-1:0]                  i_mode,
    input lock_t          [NUM_CHANNELS-1:0]                  i_lock,
    input logic           [NUM_CHANNELS-1:0][SEQ_STATE_W-1:0] i_seq_state,
    input logic           [NUM_CHANNELS-1:0]                  i_auto_restart,
    input restart_cause_e [NUM_CHANNELS-1:0]                  i_auto_cause,
    input logic           [NUM_CHANNELS-1:0]                  i_los_wait,
    input logic                                               i_rs_done_valid,
    input logic                                               i_rs_done_fail,
    input logic           [             3:0]                  i_rs_done_bytes,
    input logic                                               i_interp_in_valid,
    input tok_t                                               i_interp_in,
    input logic                                               i_interp_out_valid,
    input tok_t                                               i_interp_out
);

  import "DPI-C" function int dh_tx_slipped(input int chan);

  localparam logic [RATIO_W-1:0] RATIO_NEAR_ONE = RATIO_W'(15_099_494);  // 0.9 in Q0.24
  localparam int SLIP_HOLD_CYCLES = 100_000;  // frame lock must outlast a slip by this much
  localparam int SLIP_POLL_CYCLES = SLOT_CYCLES;

  // CORNER EVENTS
  typedef enum logic [3:0] {
    CORNER_SKIP_LOCKED       = 4'd0,  // interpolator input without interpolant, timing locked
    CORNER_SKIP_NEAR_ONE     = 4'd1,  // the same at an NCO step of 0.9 or more
    CORNER_MODE_SEVEN_256    = 4'd2,  // mode change while seven channels run 256-QAM
    CORNER_MODE_SEVEN_LOCKED = 4'd3,  // the same with the seven in frame lock
    CORNER_SLIP_LOCKED       = 4'd4,  // 90-degree carrier slip reaches a channel in frame lock
    CORNER_SLIP_KEPT         = 4'd5,  // frame lock still held SLIP_HOLD_CYCLES after it
    CORNER_RS_8              = 4'd6,  // packet with exactly eight bytes corrected
    CORNER_RS_FAIL           = 4'd7,  // uncorrectable packet
    CORNER_LOS_RESTART       = 4'd8,  // sequencer restart for loss of signal
    CORNER_LOS_WAIT          = 4'd9,  // wait in the AGC step for the power to return
    CORNER_LOS_REACQUIRED    = 4'd10  // TS lock after a loss-of-signal restart
  } corner_e;

  // COVERGROUPS
  qam_e          mode_order;
  decim_e        mode_decim;
  logic          mode_loaded;
  logic          mode_invert;
  logic          mode_dfe;
  logic    [5:0] seq_step;  // from state in [5:3], to state in [2:0]
  corner_e       corner;

  covergroup cg_mode;
    cp_order: coverpoint mode_order {
      bins qam16 = {QAM16};
      bins qam32 = {QAM32};
      bins qam64 = {QAM64};
      bins qam128 = {QAM128};
      bins qam256 = {QAM256};
    }
    cp_rate: coverpoint mode_decim {bins d1 = {DECIM_1}; bins d2 = {DECIM_2}; bins d4 = {DECIM_4};}
    cp_rolloff: coverpoint mode_loaded {bins builtin = {1'b0}; bins loaded = {1'b1};}
    cp_invert: coverpoint mode_invert {bins plain = {1'b0}; bins inverted = {1'b1};}
    cp_eq: coverpoint mode_dfe {bins linear = {1'b0}; bins dfe = {1'b1};}
    x_mode: cross cp_order, cp_rate, cp_rolloff, cp_invert, cp_eq;
  endgroup

  covergroup cg_seq;
    cp_step: coverpoint seq_step {
      bins idle_agc = {{SEQ_IDLE, SEQ_AGC}};
      bins agc_freq = {{SEQ_AGC, SEQ_FREQ}};
      bins agc_track = {{SEQ_AGC, SEQ_TRACK}};
      bins agc_idle = {{SEQ_AGC, SEQ_IDLE}};
      bins freq_phase = {{SEQ_FREQ, SEQ_PHASE}};
      bins freq_track = {{SEQ_FREQ, SEQ_TRACK}};
      bins freq_agc = {{SEQ_FREQ, SEQ_AGC}};
      bins freq_idle = {{SEQ_FREQ, SEQ_IDLE}};
      bins phase_frame = {{SEQ_PHASE, SEQ_FRAME}};
      bins phase_track = {{SEQ_PHASE, SEQ_TRACK}};
      bins phase_agc = {{SEQ_PHASE, SEQ_AGC}};
      bins phase_idle = {{SEQ_PHASE, SEQ_IDLE}};
      bins frame_track = {{SEQ_FRAME, SEQ_TRACK}};
      bins frame_agc = {{SEQ_FRAME, SEQ_AGC}};
      bins frame_idle = {{SEQ_FRAME, SEQ_IDLE}};
      bins track_agc = {{SEQ_TRACK, SEQ_AGC}};
      bins track_idle = {{SEQ_TRACK, SEQ_IDLE}};
    }
  endgroup

  covergroup cg_corner;
    cp_corner: coverpoint corner {
      bins skip_locked = {CORNER_SKIP_LOCKED};
      bins skip_near_one = {CORNER_SKIP_NEAR_ONE};
      bins mode_seven_256 = {CORNER_MODE_SEVEN_256};
      bins mode_seven_locked = {CORNER_MODE_SEVEN_LOCKED};
      bins slip_locked = {CORNER_SLIP_LOCKED};
      bins slip_kept = {CORNER_SLIP_KEPT};
      bins rs_8 = {CORNER_RS_8};
      bins rs_fail = {CORNER_RS_FAIL};
      bins los_restart = {CORNER_LOS_RESTART};
      bins los_wait = {CORNER_LOS_WAIT};
      bins los_reacquired = {CORNER_LOS_REACQUIRED};
    }
  endgroup

  cg_mode   u_cg_mode = new;
  cg_seq    u_cg_seq = new;
  cg_corner u_cg_corner = new;

  function automatic void hit(corner_e event_id);
    corner = event_id;
    u_cg_corner.sample();
  endfunction

  // MODES
  // A channel's mode counts once at its start and once at each change. A
  // change is a start or restart in a mode other than the one it ran before.
  logic  [NUM_CHANNELS-1:0] enable_r;
  mode_t [NUM_CHANNELS-1:0] mode_r;
  mode_t                    last_mode[NUM_CHANNELS];
  bit                       ran      [NUM_CHANNELS];

  function automatic bit seven_carry_256(int chan, bit locked);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (c != chan && !(i_enable[c] && i_mode[c].order == QAM256 && (i_lock[c].frame || !locked)))
        return 0;
    end
    return NUM_CHANNELS == 8;
  endfunction

  always @(posedge i_clk) begin
    enable_r <= i_enable;
    mode_r   <= i_mode;
    if (i_rst_n) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (i_enable[c] && (!enable_r[c] || i_mode[c] != mode_r[c])) begin
          mode_order  = i_mode[c].order;
          mode_decim  = i_mode[c].decim;
          mode_loaded = i_mode[c].rolloff_loaded;
          mode_invert = i_mode[c].invert;
          mode_dfe    = i_mode[c].dfe;
          u_cg_mode.sample();
          if (ran[c] && i_mode[c] != last_mode[c]) begin
            if (seven_carry_256(c, 1'b0)) hit(CORNER_MODE_SEVEN_256);
            if (seven_carry_256(c, 1'b1)) hit(CORNER_MODE_SEVEN_LOCKED);
          end
          ran[c] = 1'b1;
          last_mode[c] = i_mode[c];
        end
      end
    end
  end

  // SEQUENCER
  logic [NUM_CHANNELS-1:0][SEQ_STATE_W-1:0] seq_state_r;

  always @(posedge i_clk) begin
    seq_state_r <= i_seq_state;
    if (i_rst_n) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (i_seq_state[c] != seq_state_r[c]) begin
          seq_step = {seq_state_r[c], i_seq_state[c]};
          u_cg_seq.sample();
        end
      end
    end
  end

  // SKIPS
  // Tokens leave the interpolator in order, so each output token pairs with
  // the oldest input token still in flight.
  bit in_flight[$];

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_flight.delete();
    end else begin
      if (i_interp_in_valid) in_flight.push_back(i_interp_in.data_valid);
      if (i_interp_out_valid && in_flight.size() > 0) begin
        automatic int chan = int'(i_interp_out.hdr.chan);
        if (in_flight.pop_front() && !i_interp_out.data_valid && chan < NUM_CHANNELS &&
            i_lock[chan].timing) begin
          hit(CORNER_SKIP_LOCKED);
          if (i_mode[chan].ratio >= RATIO_NEAR_ONE) hit(CORNER_SKIP_NEAR_ONE);
        end
      end
    end
  end

  // RS OUTCOMES
  always @(posedge i_clk) begin
    if (i_rst_n && i_rs_done_valid) begin
      if (i_rs_done_fail) hit(CORNER_RS_FAIL);
      else if (i_rs_done_bytes == 4'd8) hit(CORNER_RS_8);
    end
  end

  // CARRIER SLIP
  // The transmitter model tells when its slip has passed; the design is polled once a slot.
  bit     [NUM_CHANNELS-1:0] slipped_r;
  longint                    slip_check_at[NUM_CHANNELS];
  longint                    cycle;

  initial foreach (slip_check_at[c]) slip_check_at[c] = -1;

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (!i_rst_n) begin
      slipped_r <= '0;
    end else if (cycle % SLIP_POLL_CYCLES == 0) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (!slipped_r[c] && dh_tx_slipped(c) != 0) begin
          slipped_r[c] <= 1'b1;
          if (i_lock[c].frame) begin
            hit(CORNER_SLIP_LOCKED);
            slip_check_at[c] = cycle + SLIP_HOLD_CYCLES;
          end
        end
      end
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (slip_check_at[c] >= 0 && cycle >= slip_check_at[c]) begin
        if (i_lock[c].frame) hit(CORNER_SLIP_KEPT);
        slip_check_at[c] = -1;
      end
    end
  end

  // LOSS OF SIGNAL
  logic [NUM_CHANNELS-1:0] los_wait_r;
  logic [NUM_CHANNELS-1:0] ts_r;
  bit   [NUM_CHANNELS-1:0] after_los;

  always @(posedge i_clk) begin
    los_wait_r <= i_los_wait;
    for (int c = 0; c < NUM_CHANNELS; c++) ts_r[c] <= i_lock[c].ts;
    if (!i_rst_n) begin
      after_los <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (i_auto_restart[c] && i_auto_cause[c] == CAUSE_LOS) begin
          hit(CORNER_LOS_RESTART);
          after_los[c] <= 1'b1;
        end
        if (i_los_wait[c] && !los_wait_r[c]) hit(CORNER_LOS_WAIT);
        if (after_los[c] && i_lock[c].ts && !ts_r[c]) begin
          hit(CORNER_LOS_REACQUIRED);
          after_los[c] <= 1'b0;
        end
      end
    end
  end

endmodule

bind dh_tb dh_tb_cover #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_cover (
    .i_clk             (clk),
    .i_rst_n           (rst_n),
    .i_enable          (u_dut.chan_enable),
    .i_mode            (u_dut.chan_mode),
    .i_lock            (u_dut.chan_lock),
    .i_seq_state       (u_dut.seq_state),
    .i_auto_restart    (u_dut.auto_restart),
    .i_auto_cause      (u_dut.auto_cause),
    .i_los_wait        (u_dut.los_wait),
    .i_rs_done_valid   (u_dut.rs_done_valid),
    .i_rs_done_fail    (u_dut.rs_done_fail),
    .i_rs_done_bytes   (u_dut.rs_done_bytes),
    .i_interp_in_valid (u_dut.agc_tok_valid),
    .i_interp_in       (u_dut.agc_tok),
    .i_interp_out_valid(u_dut.interp_tok_valid),
    .i_interp_out      (u_dut.interp_tok)
);
