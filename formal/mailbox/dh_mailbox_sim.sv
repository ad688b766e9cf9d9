// Random stimulus for the mailbox properties in simulation.
module dh_mailbox_sim;
  import dh_pkg::*;
  import dh_derot_pkg::*;

  localparam int NUM_CHANNELS = 2;
  localparam int CH_W = $clog2(NUM_CHANNELS);
  localparam int CYCLES = 100_000;

  logic clk;
  logic rst_n;
  logic [NUM_CHANNELS-1:0] restart;
  live_t [NUM_CHANNELS-1:0] live;
  loopctl_t [NUM_CHANNELS-1:0] loopctl;
  mode_t [NUM_CHANNELS-1:0] mode;
  tune_t [NUM_CHANNELS-1:0] tune;
  logic tok_valid;
  tok_t tok;
  logic foff_valid;
  chan_t foff_chan;
  logic signed [FOFF_W-1:0] foff;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  dh_mailbox_harness u_harness (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_restart   (restart),
      .i_live      (live),
      .i_loopctl   (loopctl),
      .i_tok_valid (tok_valid),
      .i_tok       (tok),
      .i_foff_valid(foff_valid),
      .i_foff_chan (foff_chan),
      .i_foff      (foff),
      .i_mode      (mode),
      .i_tune      (tune)
  );

  // TOKENS
  // One token every BEAT_CYCLES cycles, SLOT_BEATS to a slot, slots in channel order
  int cycle;
  int beat;
  int slot_chan;
  logic sample_valid;
  logic hold;
  cplx_t data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      beat <= 0;
      slot_chan <= 0;
    end else begin
      cycle <= cycle + 1;
      if (cycle % BEAT_CYCLES == 0) begin
        beat <= (beat + 1) % SLOT_BEATS;
        if (beat == SLOT_BEATS - 1) slot_chan <= (slot_chan + 1) % NUM_CHANNELS;
      end
    end
  end

  always_comb begin
    tok = '0;
    tok_valid = rst_n && (cycle % BEAT_CYCLES == 0);
    tok.hdr.chan = chan_t'(slot_chan);
    tok.hdr.beat = BEAT_W'(beat);
    tok.hdr.first = (beat == 0);
    tok.hdr.last = (beat == SLOT_BEATS - 1);
    tok.data_valid = sample_valid;
    tok.strobe = sample_valid && (beat % 2 == 0);
    tok.hold = hold;
    tok.data = sample_valid ? data : '0;
  end

  // POSTS, RESTARTS AND SETTINGS
  // Posts of either sign and now and then at full scale, so sums saturate
  int reads_with_post;
  int posts;

  always_ff @(posedge clk) begin
    sample_valid <= ($urandom_range(7) != 0);
    hold <= ($urandom_range(63) == 0);
    data <= cplx_t'($urandom);
    foff_valid <= ($urandom_range(4) == 0);
    foff_chan <= chan_t'($urandom_range(NUM_CHANNELS - 1));
    foff <= ($urandom_range(
        3
    ) == 0) ? (($urandom_range(
        1
    ) == 0) ? 24'sh7fffff : -24'sh800000) : FOFF_W'($signed(
        $urandom_range(4095)
    ) - 2048);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      restart[c] <= ($urandom_range(999) == 0);
      if (!rst_n || ($urandom_range(1999) == 0)) begin
        loopctl[c] <= loopctl_t'($urandom);
        live[c] <= live_t'({$urandom, $urandom});
        mode[c] <= mode_t'({$urandom, $urandom});
        tune[c] <= tune_t'({
          $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
        });
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_with_post <= 0;
      posts <= 0;
    end else begin
      if (foff_valid) posts <= posts + 1;
      if (foff_valid && tok_valid && tok.hdr.first && (foff_chan == tok.hdr.chan)) begin
        reads_with_post <= reads_with_post + 1;
      end
    end
  end

  initial begin
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES) @(posedge clk);
    if (reads_with_post == 0) begin
      $error("dh_mailbox_sim: no post met the read of its channel");
    end else begin
      $display("dh_mailbox_sim PASSED: %0d posts, %0d of them in the cycle of their channel's read",
               posts, reads_with_post);
    end
    $finish;
  end

endmodule
