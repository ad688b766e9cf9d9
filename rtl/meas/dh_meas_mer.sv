// Decision error power per channel, summed over windows of 2^N symbols.
module dh_meas_mer
  import dh_pkg::*;
#(
    parameter int NUM_CHANNELS = 8,
    localparam int CH_W = $clog2(NUM_CHANNELS),
    localparam int LOG2_W = 5
) (
    input logic i_clk,
    input logic i_rst_n,

    // DECISIONS
    input logic                      i_dec_valid,
    input dec_t                      i_dec,
    input epoch_t [NUM_CHANNELS-1:0] i_epoch,

    // CHANNEL STATE
    input logic     [NUM_CHANNELS-1:0][LOG2_W-1:0] i_log2,
    input eq_mode_e [NUM_CHANNELS-1:0]             i_eq_mode,

    // RESULTS
    output logic [NUM_CHANNELS-1:0][      31:0] o_mer,
    output logic [NUM_CHANNELS-1:0][       7:0] o_posts,
    output logic [NUM_CHANNELS-1:0]             o_lms,
    output logic [NUM_CHANNELS-1:0][LOG2_W-1:0] o_log2
);

  localparam int LEVEL_SHIFT = 9;  // one decision level is 512 slicer-input LSBs
  localparam int ERR_W = SAMPLE_W + 1;
  localparam int SQ_W = 32;  // (2^15 + 15 * 2^9)^2 stays below 2^31
  localparam int ACC_W = 40;
  localparam int POST_SHIFT = 8;
  localparam int LOG2_MIN = 4;
  localparam int LOG2_MAX = 20;
  localparam int COUNT_W = LOG2_MAX;
  localparam int MODE_GUARD = 8;  // decisions of one equalizer slot at most
  localparam int GUARD_W = $clog2(MODE_GUARD + 1);

  typedef struct packed {
    chan_t  chan;
    epoch_t epoch;
    logic   hold;
  } tag_t;

  // DECISION STAGE
  logic dec_valid_r;
  tag_t dec_tag_r;
  cplx_t dec_sample_r;
  logic signed [4:0] dec_re_r;
  logic signed [4:0] dec_im_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_valid_r <= 1'b0;
    end else begin
      dec_valid_r <= i_dec_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    dec_tag_r    <= '{chan: i_dec.chan, epoch: i_dec.epoch, hold: i_dec.hold};
    dec_sample_r <= i_dec.slicer_in;
    dec_re_r     <= i_dec.re;
    dec_im_r     <= i_dec.im;
  end

  // ERROR
  logic err_valid_r;
  tag_t err_tag_r;
  logic signed [ERR_W-1:0] err_re_r;
  logic signed [ERR_W-1:0] err_im_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
    end else begin
      err_valid_r <= dec_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    err_tag_r <= dec_tag_r;
    err_re_r  <= (ERR_W'(dec_re_r) <<< LEVEL_SHIFT) - ERR_W'(dec_sample_r.re);
    err_im_r  <= (ERR_W'(dec_im_r) <<< LEVEL_SHIFT) - ERR_W'(dec_sample_r.im);
  end

  // SQUARES
  logic sq_valid_r;
  tag_t sq_tag_r;
  logic [SQ_W-1:0] sq_re_r;
  logic [SQ_W-1:0] sq_im_r;
  logic signed [2*ERR_W-1:0] sq_re;
  logic signed [2*ERR_W-1:0] sq_im;

  assign sq_re = err_re_r * err_re_r;
  assign sq_im = err_im_r * err_im_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sq_valid_r <= 1'b0;
    end else begin
      sq_valid_r <= err_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    sq_tag_r <= err_tag_r;
    sq_re_r  <= SQ_W'(sq_re);
    sq_im_r  <= SQ_W'(sq_im);
  end

  // SYMBOL POWER
  logic sum_valid_r;
  tag_t sum_tag_r;
  logic [SQ_W-1:0] sum_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_valid_r <= 1'b0;
    end else begin
      sum_valid_r <= sq_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    sum_tag_r <= sq_tag_r;
    sum_r     <= sq_re_r + sq_im_r;
  end

  // WINDOW RESTARTS
  // A new epoch or a change between any two equalizer modes ends the window in
  // progress; the flag holds until the channel's next counted decision opens a fresh one.
  // The equalizer takes its mode at its own slot boundary, so after a mode
  // change up to one slot of decisions can still come from the old mode. The
  // guard leaves out that many decisions before the new window opens.
  epoch_t   [NUM_CHANNELS-1:0]              epoch_prev_r;
  eq_mode_e [NUM_CHANNELS-1:0]              mode_prev_r;
  logic     [NUM_CHANNELS-1:0]              discard_r;
  logic     [NUM_CHANNELS-1:0]              discard_now;
  logic     [NUM_CHANNELS-1:0]              mode_change;
  logic     [NUM_CHANNELS-1:0][GUARD_W-1:0] guard_r;

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      mode_change[c] = i_eq_mode[c] != mode_prev_r[c];
      discard_now[c] = (i_epoch[c] != epoch_prev_r[c]) || mode_change[c];
    end
  end

  // ACCUMULATION
  logic [NUM_CHANNELS-1:0][ACC_W-1:0] acc_r;
  logic [NUM_CHANNELS-1:0][COUNT_W-1:0] count_r;
  logic [NUM_CHANNELS-1:0][LOG2_W-1:0] win_log2_r;
  logic [NUM_CHANNELS-1:0] win_lms_r;
  logic [CH_W-1:0] chan;
  logic current;
  logic guarded;
  logic take;
  logic open_new;
  logic [LOG2_W-1:0] log2_clamped;
  logic [LOG2_W-1:0] log2_use;
  logic [ACC_W-1:0] acc_base;
  logic [COUNT_W-1:0] count_base;
  logic [ACC_W:0] acc_sum;
  logic [ACC_W-1:0] acc_next;
  logic [COUNT_W-1:0] window_last;
  logic window_end;

  assign chan = sum_tag_r.chan[CH_W-1:0];
  assign current = sum_valid_r && (sum_tag_r.epoch == i_epoch[chan]);
  assign guarded = (guard_r[chan] != '0) || mode_change[chan];
  assign take = current && !guarded && !sum_tag_r.hold;
  assign open_new = (count_r[chan] == '0) || discard_r[chan] || discard_now[chan];

  always_comb begin
    if (i_log2[chan] < LOG2_W'(LOG2_MIN)) begin
      log2_clamped = LOG2_W'(LOG2_MIN);
    end else if (i_log2[chan] > LOG2_W'(LOG2_MAX)) begin
      log2_clamped = LOG2_W'(LOG2_MAX);
    end else begin
      log2_clamped = i_log2[chan];
    end
  end

  assign log2_use = open_new ? log2_clamped : win_log2_r[chan];
  assign acc_base = open_new ? '0 : acc_r[chan];
  assign count_base = open_new ? '0 : count_r[chan];
  assign acc_sum = {1'b0, acc_base} + (ACC_W + 1)'(sum_r);
  assign acc_next = acc_sum[ACC_W] ? '1 : acc_sum[ACC_W-1:0];
  assign window_last = ~({COUNT_W{1'b1}} << log2_use);
  assign window_end = (count_base == window_last);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_prev_r <= '0;
      mode_prev_r  <= {NUM_CHANNELS{EQ_HOLD}};
      discard_r    <= '0;
      guard_r      <= '0;
      count_r      <= '0;
      win_log2_r   <= '0;
      win_lms_r    <= '0;
      o_mer        <= '0;
      o_posts      <= '0;
      o_lms        <= '0;
      o_log2       <= '0;
    end else begin
      epoch_prev_r <= i_epoch;
      mode_prev_r  <= i_eq_mode;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (discard_now[c]) begin
          discard_r[c] <= 1'b1;
        end else if (take && chan == CH_W'(c)) begin
          discard_r[c] <= 1'b0;
        end
      end

      // Guard count, every decision of the current epoch, held or not
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (i_epoch[c] != epoch_prev_r[c]) begin
          guard_r[c] <= '0;
        end else if (mode_change[c]) begin
          guard_r[c] <= GUARD_W'(MODE_GUARD) - GUARD_W'(current && chan == CH_W'(c));
        end else if (current && chan == CH_W'(c) && guard_r[c] != '0) begin
          guard_r[c] <= guard_r[c] - GUARD_W'(1);
        end
      end

      if (take) begin
        if (open_new) begin
          win_log2_r[chan] <= log2_clamped;
          win_lms_r[chan]  <= i_eq_mode[chan] == EQ_LMS;
        end
        if (window_end) begin
          count_r[chan] <= '0;
          o_mer[chan]   <= acc_next[ACC_W-1:POST_SHIFT];
          o_posts[chan] <= o_posts[chan] + 8'd1;
          o_lms[chan]   <= win_lms_r[chan];
          o_log2[chan]  <= log2_use;
        end else begin
          count_r[chan] <= count_base + COUNT_W'(1);
        end
      end
    end
  end

  // The sum needs no reset, since a window always opens from zero.
  always_ff @(posedge i_clk) begin
    if (take) begin
      acc_r[chan] <= acc_next;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_dec_chan_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dec_valid |-> 4'(i_dec.chan) < 4'(NUM_CHANNELS));

  a_square_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      err_valid_r |-> sq_re[2*ERR_W-1:SQ_W-1] == '0 && sq_im[2*ERR_W-1:SQ_W-1] == '0);

  a_count_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take && !open_new |-> count_r[chan] <= window_last);

  a_guard_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sum_valid_r |-> guard_r[chan] <= GUARD_W'(MODE_GUARD));

  a_held_not_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sum_tag_r.hold |-> !take);

  a_log2_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take |-> log2_use >= LOG2_W'(LOG2_MIN) && log2_use <= LOG2_W'(LOG2_MAX));
`endif

endmodule
