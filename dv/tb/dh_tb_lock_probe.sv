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
  longint taps_every = 0;
  longint cycle = 0;

  initial begin
    enable = $test$plusargs("trace_lock");
    void'($value$plusargs("trace_lock_channels=%h", channels));
    void'($value$plusargs("trace_lock_taps=%d", taps_every));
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
    int     gain;
    int     age;
    int     track;
    int     self_hold;
    bit     revert;
    int     gain_before;
    int     noise;
    int     level;
    int     outer;
    int     spread;
    string  taps;
  } capture_t;

  // Tap magnitudes in dB below one, forward then feedback
  function automatic string tap_summary();
    string text = "";
    for (int k = 0; k < dh_eq_pkg::NUM_TAPS + dh_eq_pkg::FB_TAPS; k++) begin
      real re, im, power;
      if (k < dh_eq_pkg::NUM_TAPS) begin
        re = real'(u_dut.u_eq.retired.taps[k].re);
        im = real'(u_dut.u_eq.retired.taps[k].im);
      end else begin
        re = real'(u_dut.u_eq.retired.fb_taps[k-dh_eq_pkg::NUM_TAPS].re);
        im = real'(u_dut.u_eq.retired.fb_taps[k-dh_eq_pkg::NUM_TAPS].im);
      end
      power = (re * re + im * im) / (2.0 ** 36);
      text  = {text, $sformatf("%0d,", power > 1e-6 ? int'(-10.0 * $log10(power)) : 99)};
    end
    return text;
  endfunction

  capture_t captured[2];

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (enable && i_rst_n) begin
      captured[1] <= captured[0];
      if (u_dut.u_eq.u_lock.post) begin
        captured[0].chan <= int'(u_dut.u_eq.u_lock.i_retired_chan);
        captured[0].power <= int'(u_dut.u_eq.u_lock.i_retired_power);
        captured[0].lms <= u_dut.u_eq.u_lock.i_retired_lms;
        captured[0].run <= u_dut.u_eq.u_lock.i_retired_run;
        captured[0].narrow <= u_dut.u_eq.u_lock.i_retired_narrow;
        captured[0].held <= u_dut.u_eq.u_lock.i_retired_held;
        captured[0].avg <= longint'(u_dut.u_eq.retired.phase.phase_avg);
        captured[0].freq <= longint'(u_dut.u_eq.retired.phase.freq);
        captured[0].gain <= int'(u_dut.u_eq.retired.gain[u_dut.u_eq.retired.count[1:0]-2'd1]);
        captured[0].age <= int'(u_dut.u_eq.retired.lms_age);
        captured[0].track <= int'(u_dut.u_eq.retired.track);
        captured[0].self_hold <= int'(u_dut.u_eq.retired.self_hold);
        captured[0].revert <= u_dut.u_eq.retired.revert;
        captured[0].gain_before <= int'(u_dut.u_eq.retired.gain_before);
        captured[0].noise <= int'(u_dut.u_eq.retired.noise_sum);
        captured[0].level <= int'(u_dut.u_eq.retired.level_sum);
        captured[0].outer <= int'(u_dut.u_eq.retired.outer_sum);
        captured[0].spread <= int'(u_dut.u_eq.retired.spread_sum);
        if (taps_every > 0 && (cycle % taps_every) < 400) captured[0].taps <= tap_summary();
        else captured[0].taps <= "";
      end
    end
  end

  // PHASE DETECTOR PER SLOT
  // Mean and spread of the loop error of each channel's symbols since its last post
  real err_sum[NUM_CHANNELS];
  real err_square[NUM_CHANNELS];
  real lock_sum[NUM_CHANNELS];
  int err_count[NUM_CHANNELS];
  int dd_count[NUM_CHANNELS];
  initial
    foreach (err_count[c]) begin
      err_sum[c] = 0;
      err_square[c] = 0;
      lock_sum[c] = 0;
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
        lock_sum[c] += real'(u_dut.u_eq.u_phase.i_lock);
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
            "LOCKPOST %0d ch=%0d st=%0d lock=%03x W=%0d F=%0d lms=%0d run=%0d narrow=%0d held=%0d A=%0d f=%0d good=%0d bad=%0d cgood=%0d cbad=%0d restart=%0d emean=%0.1f erms=%0.1f n=%0d dd=%0d ti=%0d tp=%0.1f D=%0d a=%0d age=%0d t=%0d s=%0d r=%0d b=%0d N=%0d V=%0d Wo=%0d Ds=%0d K=%0.0f taps=%s",
            cycle, c, int'(u_dut.seq_state[c]), u_dut.chan_lock[c],
            int'(u_dut.u_eq.u_lock.weighted_r), captured[1].power, captured[1].lms,
            captured[1].run, captured[1].narrow, captured[1].held, captured[1].avg,
            captured[1].freq, u_dut.u_eq.o_lock.good, u_dut.u_eq.o_lock.bad,
            u_dut.u_eq.o_lock_carrier.good, u_dut.u_eq.o_lock_carrier.bad, u_dut.chan_restart[c],
            err_count[c] > 0 ? err_sum[c] / err_count[c] : 0.0, err_count[c] > 0 ? $sqrt
            (err_square[c] / err_count[c]) : 0.0, err_count[c], dd_count[c], tim_integ[c],
            tim_count[c] > 0 ? tim_sum[c] / tim_count[c] : 0.0, derot_freq[c], captured[1].gain,
            captured[1].age, captured[1].track, captured[1].self_hold, captured[1].revert,
            captured[1].gain_before, captured[1].noise, captured[1].level, captured[1].outer,
            captured[1].spread, err_count[c] > 0 ? lock_sum[c] / err_count[c] : 0.0,
            captured[1].taps);
        err_sum[c] = 0;
        err_square[c] = 0;
        lock_sum[c] = 0;
        err_count[c] = 0;
        dd_count[c] = 0;
        tim_sum[c] = 0;
        tim_count[c] = 0;
      end
    end
  end

  // DECISIONS OF ONE CHANNEL IN A WINDOW
  int     dump_chan = -1;
  longint dump_from = 0;
  longint dump_to = 0;
  initial begin
    void'($value$plusargs("trace_lock_dump_chan=%d", dump_chan));
    void'($value$plusargs("trace_lock_dump_from=%d", dump_from));
    void'($value$plusargs("trace_lock_dump_to=%d", dump_to));
  end

  always @(posedge i_clk) begin
    if (enable && i_rst_n && u_dut.u_eq.o_dec_valid && int'(u_dut.u_eq.o_dec.chan) == dump_chan
        && cycle >= dump_from && cycle < dump_to) begin
      $fdisplay(file, "DEC %0d %0d %0d %0d %0d %0d", cycle, u_dut.u_eq.o_dec.slicer_in.re,
                u_dut.u_eq.o_dec.slicer_in.im, u_dut.u_eq.o_dec.re, u_dut.u_eq.o_dec.im,
                u_dut.u_eq.o_dec.hold);
    end
  end

  // AUTOMATIC RESTARTS
  always @(posedge i_clk) begin
    if (enable && i_rst_n) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (u_dut.auto_restart[c] && ((channels >> c) & 1)) begin
          $fdisplay(file, "RESTART %0d ch=%0d cause=%0d", cycle, c, int'(u_dut.auto_cause[c]));
        end
      end
    end
  end

  final if (enable) $fclose(file);

endmodule
