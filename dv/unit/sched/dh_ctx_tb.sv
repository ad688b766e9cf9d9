// Self-checking testbench of the context store behind three dummy stages.
module dh_ctx_tb #(
    parameter int NUM_CHANNELS = 8
);
  import dh_pkg::*;

  localparam int FRAME = SLOT_CYCLES * NUM_CHANNELS;
  localparam int WATCHDOG = 2_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [NUM_CHANNELS-1:0] restart = '0;
  bit writes_on = 1'b1;
  int now = 0;
  int random_restart_rate = 0;  // restarts per 1,000 cycles and channel
  int errors = 0;

  always #5 clk = !clk;

  // STAGES
  // Stage a captures its last word in the swap cycle, stage b has no drain
  // window, stage c sits on a single-port macro.
  ctx_stage #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .CTX_W       (200),
      .WORD_W      (48),
      .DRAIN_CYCLES(SLOT_CYCLES - 2 * 5 - 1),
      .LATENCY     (5)
  ) u_stage_a (
      .clk      (clk),
      .rst_n    (rst_n),
      .restart  (restart),
      .writes_on(writes_on)
  );

  ctx_stage #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .CTX_W       (64),
      .WORD_W      (64),
      .DRAIN_CYCLES(0),
      .LATENCY     (0)
  ) u_stage_b (
      .clk      (clk),
      .rst_n    (rst_n),
      .restart  (restart),
      .writes_on(writes_on)
  );

  ctx_stage #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .CTX_W       (130),
      .WORD_W      (32),
      .DRAIN_CYCLES(12),
      .LATENCY     (17),
      .MACRO       ("fakeram7_256x32")
  ) u_stage_c (
      .clk      (clk),
      .rst_n    (rst_n),
      .restart  (restart),
      .writes_on(writes_on)
  );

  // WATCHDOG AND RANDOM RESTARTS
  always @(posedge clk) begin
    now++;
    if (now > WATCHDOG) $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG);
  end

  always @(negedge clk) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (random_restart_rate != 0) restart[c] <= ($urandom_range(999) < random_restart_rate);
    end
  end

  task automatic frames(int n);
    repeat (n * FRAME) @(negedge clk);
  endtask

  task automatic block_reset(int length);
    rst_n <= 1'b0;
    repeat (length) @(negedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic check_stage(string name, int stage_errors, int swaps, int fresh, int same_chan,
                             int at_swap, int in_shadow, int working, int draining,
                             int drain_cycles);
    $display(
        "ctx %0d channels, stage %s: %0d swaps, %0d fresh, %0d same-channel slots, restarts %0d at swap, %0d in shadow, %0d working, %0d draining",
        NUM_CHANNELS, name, swaps, fresh, same_chan, at_swap, in_shadow, working, draining);
    errors += stage_errors;
    if (at_swap == 0 || in_shadow == 0 || working == 0 || (drain_cycles > 0 && draining == 0)) begin
      errors++;
      $error("stage %s: a restart case was not reached", name);
    end
    if (NUM_CHANNELS == 2 && same_chan == 0) begin
      errors++;
      $error("stage %s: no slot with write-back and prefetch of one channel", name);
    end
  endtask

  initial begin
    repeat (3) @(negedge clk);
    rst_n <= 1'b1;

    // contexts accumulate without restarts
    frames(20);

    // a restart of channel 0 at every cycle of the frame
    for (int offset = 0; offset < FRAME; offset++) begin
      repeat (offset) @(negedge clk);
      restart[0] <= 1'b1;
      @(negedge clk);
      restart[0] <= 1'b0;
      repeat (2 * FRAME - offset - 1) @(negedge clk);
    end

    // random restarts, several channels at once at times
    random_restart_rate = 3;
    frames(200);
    random_restart_rate = 0;
    restart <= '0;
    frames(4);

    // block reset in mid-traffic
    repeat ($urandom_range(FRAME)) @(negedge clk);
    block_reset($urandom_range(5, 1));
    frames(20);

    check_stage("a", u_stage_a.errors, u_stage_a.swaps, u_stage_a.fresh_swaps,
                u_stage_a.same_chan_slots, u_stage_a.restart_incoming_at_swap,
                u_stage_a.restart_in_shadow, u_stage_a.restart_working, u_stage_a.restart_draining,
                SLOT_CYCLES - 11);
    check_stage("b", u_stage_b.errors, u_stage_b.swaps, u_stage_b.fresh_swaps,
                u_stage_b.same_chan_slots, u_stage_b.restart_incoming_at_swap,
                u_stage_b.restart_in_shadow, u_stage_b.restart_working, u_stage_b.restart_draining,
                0);
    check_stage("c", u_stage_c.errors, u_stage_c.swaps, u_stage_c.fresh_swaps,
                u_stage_c.same_chan_slots, u_stage_c.restart_incoming_at_swap,
                u_stage_c.restart_in_shadow, u_stage_c.restart_working, u_stage_c.restart_draining,
                12);
    if (errors != 0) $fatal(1, "ctx %0d channels: FAILED with %0d errors", NUM_CHANNELS, errors);
    $display("ctx %0d channels: PASSED", NUM_CHANNELS);
    $finish;
  end

endmodule
