// AXI4-Stream sample source driving every channel at its own cadence.
module dh_tb_source #(
    parameter int NUM_CHANNELS = 8,
    parameter int CH_W = 3
) (
    input  logic            i_clk,
    input  logic            i_rst_n,
    output logic            o_tvalid,
    input  logic            i_tready,
    output logic [    31:0] o_tdata,
    output logic [CH_W-1:0] o_tdest
);

  import "DPI-C" function void dh_dpi_tx_sample(
    input  int chan,
    output int re,
    output int im
  );

  localparam int PERIOD = 3 * NUM_CHANNELS;  // cycles per sample of one channel

  // CADENCE STATE
  // Sample n of a channel is due at start + (n + offset) * PERIOD. The offset
  // walks between -jitter and +jitter, so the source runs up to jitter samples
  // ahead of or behind the average cadence.
  bit running[NUM_CHANNELS] = '{default: 0};
  int jitter[NUM_CHANNELS];
  int offset[NUM_CHANNELS];
  int target[NUM_CHANNELS];
  longint start_cycle[NUM_CHANNELS];
  longint sent[NUM_CHANNELS] = '{default: 0};
  longint due[NUM_CHANNELS];
  longint cycle = 0;
  int gap_percent = 3;  // chance of a fresh offset target per sample
  int reset_beat_chan = -1;  // one beat in the first cycle after the next reset
  bit reset_beat_due = 0;

  function automatic void start(int chan, int samples_jitter);
    running[chan] = 1;
    jitter[chan] = samples_jitter;
    offset[chan] = 0;
    target[chan] = 0;
    sent[chan] = 0;
    start_cycle[chan] = cycle + 4;
    due[chan] = start_cycle[chan];
  endfunction

  // New bound for a running channel; the offset walks back inside it.
  function automatic void set_jitter(int chan, int samples_jitter);
    jitter[chan] = samples_jitter;
    target[chan] = 0;
  endfunction

  // The beat carries zero data and does not advance the model's transmitter.
  function automatic void beat_after_reset(int chan);
    reset_beat_chan = chan;
  endfunction

  function automatic void stop(int chan);
    running[chan] = 0;
  endfunction

  function automatic void schedule_next(int chan);
    if ($urandom_range(99) < gap_percent)
      target[chan] = $urandom_range(2 * jitter[chan]) - jitter[chan];
    if (offset[chan] < target[chan]) offset[chan]++;
    else if (offset[chan] > target[chan]) offset[chan]--;
    due[chan] = start_cycle[chan] + (sent[chan] + offset[chan]) * PERIOD;
  endfunction

  // ISSUE
  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (!i_rst_n) begin
      o_tvalid <= 1'b0;
      foreach (running[c]) running[c] = 0;
      reset_beat_due = reset_beat_chan >= 0;
    end else if (reset_beat_due) begin
      o_tvalid <= 1'b1;
      o_tdata  <= '0;
      o_tdest  <= CH_W'(reset_beat_chan);
      reset_beat_chan = -1;
      reset_beat_due  = 0;
    end else if (!o_tvalid || i_tready) begin
      int pick;
      pick = -1;
      for (int c = 0; c < NUM_CHANNELS; c++)
      if (running[c] && due[c] <= cycle && (pick < 0 || due[c] < due[pick])) pick = c;
      o_tvalid <= pick >= 0;
      if (pick >= 0) begin
        int re, im;
        dh_dpi_tx_sample(pick, re, im);
        o_tdata <= {4'h0, im[11:0], 4'h0, re[11:0]};
        o_tdest <= CH_W'(pick);
        sent[pick]++;
        schedule_next(pick);
      end
    end
  end

endmodule
