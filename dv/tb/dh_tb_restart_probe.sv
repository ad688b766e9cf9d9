// What one channel's restarts leave at every stage input and in every context store.
module dh_tb_restart_probe
  import dh_pkg::*;
#(
    parameter int NUM_CHANNELS = 8,
    parameter int INPUTS = 6,
    parameter int STORES = 7
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [NUM_CHANNELS-1:0] i_restart,
    input epoch_t [NUM_CHANNELS-1:0] i_epoch,
    input logic [INPUTS-1:0] i_valid,
    input tok_t i_raw[INPUTS],  // ahead of the stage's epoch gate
    input tok_t i_gated[INPUTS],  // after it
    input logic [STORES-1:0] i_swap,
    input chan_t i_swap_chan[STORES],
    input logic [STORES-1:0] i_work_reset  // the working set equals the stage's reset context
);

  localparam string INPUT_NAMES[INPUTS] = '{
      "decimator",
      "AGC",
      "interpolator",
      "derotator",
      "matched filter",
      "timing detector and equalizer"
  };
  localparam string STORE_NAMES[STORES] = '{
      "decimator",
      "AGC",
      "interpolator",
      "derotator",
      "matched filter",
      "timing detector",
      "equalizer"
  };

  logic enable = 1'b0;
  int   subject = -1;
  int   restarts = 0;
  int   errors = 0;

  initial enable = $value$plusargs("restart_probe=%d", subject);

  // STAGE INPUTS
  // A restart opens the subject's slot at an input when the subject's slot
  // is running there, or starts in the restart cycle. The slot closes at its
  // last beat or at another channel's token.
  logic [INPUTS-1:0] in_subject_slot;  // the latest token was the subject's, before its last beat
  logic [INPUTS-1:0] open;
  epoch_t old_epoch;
  int stale_now[INPUTS];  // old-epoch samples met after the current restart
  int stale_samples[INPUTS];
  int stale_restarts[INPUTS];
  int leaked[INPUTS];  // old-epoch samples that passed the gate
  int restart_cycle;
  int cycle = 0;

  initial begin
    in_subject_slot = '0;
    open = '0;
    foreach (stale_samples[g]) begin
      stale_now[g] = 0;
      stale_samples[g] = 0;
      stale_restarts[g] = 0;
      leaked[g] = 0;
    end
  end

  always @(posedge i_clk) begin
    cycle++;
    if (!i_rst_n || !enable) begin
      in_subject_slot = '0;
      open = '0;
    end else begin
      if (i_restart[subject]) begin
        restarts++;
        restart_cycle = cycle;
        old_epoch = i_epoch[subject];
        for (int g = 0; g < INPUTS; g++) begin
          if (stale_now[g] > 0) stale_restarts[g]++;
          stale_now[g] = 0;
          open[g] = in_subject_slot[g] ||
              (i_valid[g] && i_raw[g].hdr.first && int'(i_raw[g].hdr.chan) == subject);
        end
      end

      for (int g = 0; g < INPUTS; g++) begin
        if (i_valid[g]) begin
          if (int'(i_raw[g].hdr.chan) != subject) begin
            open[g] = 1'b0;
          end else if (open[g] && i_raw[g].data_valid) begin
            if (i_raw[g].hdr.epoch != old_epoch) begin
              errors++;
              $error("restart probe: %s input took a new-epoch sample %0d cycles after the restart",
                     INPUT_NAMES[g], cycle - restart_cycle);
            end else begin
              stale_now[g]++;
              stale_samples[g]++;
              if (i_gated[g].data_valid || i_gated[g].strobe) begin
                errors++;
                leaked[g]++;
                $error(
                    "restart probe: %s input passed an old-epoch sample %0d cycles after the restart",
                    INPUT_NAMES[g], cycle - restart_cycle);
              end
            end
          end
          in_subject_slot[g] = int'(i_raw[g].hdr.chan) == subject && !i_raw[g].hdr.last;
          if (int'(i_raw[g].hdr.chan) == subject && i_raw[g].hdr.last) open[g] = 1'b0;
        end
      end
    end
  end

  // CONTEXT STORES
  // The first swap into the subject in the restart cycle or later must
  // deliver the reset context.
  logic [STORES-1:0] pending;
  logic [STORES-1:0] check_r;
  int fresh_checked[STORES];

  initial begin
    pending = '0;
    check_r = '0;
    foreach (fresh_checked[s]) fresh_checked[s] = 0;
  end

  always @(posedge i_clk) begin
    if (!i_rst_n || !enable) begin
      pending = '0;
      check_r <= '0;
    end else begin
      for (int s = 0; s < STORES; s++) begin
        if (check_r[s]) begin
          fresh_checked[s]++;
          if (!i_work_reset[s]) begin
            errors++;
            $error(
                "restart probe: the %s's first swap into channel %0d after a restart kept old state",
                STORE_NAMES[s], subject);
          end
        end
        if (i_restart[subject]) pending[s] = 1'b1;
        check_r[s] <= pending[s] && i_swap[s] && int'(i_swap_chan[s]) == subject;
        if (pending[s] && i_swap[s] && int'(i_swap_chan[s]) == subject) pending[s] = 1'b0;
      end
    end
  end

  // REPORT
  // Returns the number of failed checks. Every input must have met old-epoch
  // samples after a restart within the subject's slot, and every store a
  // fresh swap after every restart.
  function automatic int report();
    int failures = errors;
    if (!enable) return 0;
    for (int g = 0; g < INPUTS; g++) begin
      if (stale_now[g] > 0) stale_restarts[g]++;
      stale_now[g] = 0;
      $display(
          "restart probe: %s input, %0d of %0d restarts met %0d old-epoch samples in the slot, %0d passed the gate",
          INPUT_NAMES[g], stale_restarts[g], restarts, stale_samples[g], leaked[g]);
      if (stale_restarts[g] == 0) begin
        failures++;
        $error("restart probe: no restart met an old-epoch sample at the %s input", INPUT_NAMES[g]);
      end
    end
    for (int s = 0; s < STORES; s++) begin
      $display(
          "restart probe: %s store, %0d swaps after %0d restarts started from the reset context",
          STORE_NAMES[s], fresh_checked[s], restarts);
      if (restarts == 0 || fresh_checked[s] != restarts) begin
        failures++;
        $error("restart probe: %0d fresh swaps of the %s for %0d restarts", fresh_checked[s],
               STORE_NAMES[s], restarts);
      end
    end
    return failures;
  endfunction

endmodule
