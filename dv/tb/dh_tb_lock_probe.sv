// Lock-post probe: every equalizer lock post of the selected channels with the phase loop and sequencer beside it.
module dh_tb_lock_probe
  import dh_pkg::*;
#(
    parameter int NUM_CHANNELS = 8
) (
    input logic i_clk,
    input logic i_rst_n
);

  bit     enable = 0;
  int     channels = 'h07;
  int     file;
  longint cycle = 0;

  initial begin
    enable = $test$plusargs("trace_lock");
    void'($value$plusargs("trace_lock_channels=%h", channels));
    if (enable) file = $fopen("lockpost.log", "w");
  end

  // CAPTURE AT THE POST
  // The retired set is read in the cycle of the post, and the verdict leaves
  // two cycles later.
  typedef struct {
    int     chan;
    int     power;
    bit     lms;
    bit     run;
    bit     narrow;
    bit     held;
    longint avg;
    longint freq;
  } capture_t;

  capture_t captured[2];

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (enable && i_rst_n) begin
      captured[1] <= captured[0];
      if (u_dut.u_eq.u_lock.post) begin
        captured[0].chan   <= int'(u_dut.u_eq.u_lock.i_retired_chan);
        captured[0].power  <= int'(u_dut.u_eq.u_lock.i_retired_power);
        captured[0].lms    <= u_dut.u_eq.u_lock.i_retired_lms;
        captured[0].run    <= u_dut.u_eq.u_lock.i_retired_run;
        captured[0].narrow <= u_dut.u_eq.u_lock.i_retired_narrow;
        captured[0].held   <= u_dut.u_eq.u_lock.i_retired_held;
        captured[0].avg    <= longint'(u_dut.u_eq.retired.phase.phase_avg);
        captured[0].freq   <= longint'(u_dut.u_eq.retired.phase.freq);
      end
    end
  end

  // PHASE DETECTOR PER SLOT
  // Mean and spread of the loop error of each channel's symbols since its last post
  real err_sum[NUM_CHANNELS];
  real err_square[NUM_CHANNELS];
  int err_count[NUM_CHANNELS];
  int dd_count[NUM_CHANNELS];
  initial
    foreach (err_count[c]) begin
      err_sum[c] = 0;
      err_square[c] = 0;
      err_count[c] = 0;
      dd_count[c] = 0;
    end

  always @(posedge i_clk) begin
    if (enable && i_rst_n && u_dut.u_eq.u_phase.i_valid) begin
      int  c;
      real e;
      c = int'(u_dut.u_eq.u_phase.i_desc.chan);
      e = real'(u_dut.u_eq.u_phase.i_err);
      if (c < NUM_CHANNELS) begin
        err_sum[c] += e;
        err_square[c] += e * e;
        err_count[c]++;
        dd_count[c] += int'(u_dut.u_eq.u_phase.i_desc.phase_dd);
      end
    end
  end

  // TIMING LOOP PER SLOT
  // Last integrator and mean proportional step of each channel since its last post
  longint tim_integ[NUM_CHANNELS];
  real tim_sum[NUM_CHANNELS];
  int tim_count[NUM_CHANNELS];
  initial
    foreach (tim_count[c]) begin
      tim_integ[c] = 0;
      tim_sum[c]   = 0;
      tim_count[c] = 0;
    end

  always @(posedge i_clk) begin
    if (enable && i_rst_n && u_dut.u_ted.o_tim_valid) begin
      int c;
      c = int'(u_dut.u_ted.o_tim_chan);
      if (c < NUM_CHANNELS) begin
        tim_integ[c] = longint'(u_dut.u_ted.o_tim_integ);
        tim_sum[c] += real'(u_dut.u_ted.o_tim_prop);
        tim_count[c]++;
      end
    end
  end

  // DEROTATOR LOOP FREQUENCY
  longint derot_freq[NUM_CHANNELS];
  initial foreach (derot_freq[c]) derot_freq[c] = 0;

  always @(posedge i_clk) begin
    if (enable && i_rst_n && u_dut.u_derot.retired_we) begin
      int c;
      c = int'(u_dut.u_derot.stage_tok_r[u_dut.u_derot.END_STAGE].hdr.chan);
      if (c < NUM_CHANNELS) derot_freq[c] = longint'(u_dut.u_derot.retired_d.freq);
    end
  end

  // PRINT AT THE VERDICT
  always @(posedge i_clk) begin
    if (enable && i_rst_n && u_dut.u_eq.o_lock_valid) begin
      int c;
      c = int'(u_dut.u_eq.o_lock.chan);
      if (c < NUM_CHANNELS && ((channels >> c) & 1)) begin
        $fdisplay(
            file,
            "LOCKPOST %0d ch=%0d st=%0d lock=%03x W=%0d F=%0d lms=%0d run=%0d narrow=%0d held=%0d A=%0d f=%0d good=%0d bad=%0d cgood=%0d cbad=%0d restart=%0d emean=%0.1f erms=%0.1f n=%0d dd=%0d ti=%0d tp=%0.1f D=%0d",
            cycle, c, int'(u_dut.seq_state[c]), u_dut.chan_lock[c],
            int'(u_dut.u_eq.u_lock.weighted_r), captured[1].power, captured[1].lms,
            captured[1].run, captured[1].narrow, captured[1].held, captured[1].avg,
            captured[1].freq, u_dut.u_eq.o_lock.good, u_dut.u_eq.o_lock.bad,
            u_dut.u_eq.o_lock_carrier.good, u_dut.u_eq.o_lock_carrier.bad, u_dut.chan_restart[c],
            err_count[c] > 0 ? err_sum[c] / err_count[c] : 0.0, err_count[c] > 0 ? $sqrt
            (err_square[c] / err_count[c]) : 0.0, err_count[c], dd_count[c], tim_integ[c],
            tim_count[c] > 0 ? tim_sum[c] / tim_count[c] : 0.0, derot_freq[c]);
        err_sum[c] = 0;
        err_square[c] = 0;
        err_count[c] = 0;
        dd_count[c] = 0;
        tim_sum[c] = 0;
        tim_count[c] = 0;
      end
    end
  end

  final if (enable) $fclose(file);

endmodule
