// Counter unit against a model of the counter rules, with counts deposited near the limit.
module tb_ctrl_count;
  import dh_pkg::*;
  import dh_ctrl_pkg::*;

  localparam int NUM_CHANNELS = 8;
  localparam int CH_W = $clog2(NUM_CHANNELS);
  localparam longint MAX = 64'hFFFF_FFFF;
  localparam int CYCLES = 200000;
  localparam int RESET_AT = 100000;  // a block reset in mid-traffic
  localparam int DEPOSIT_EVERY = 97;
  localparam string NAMES[NUM_COUNTERS] = '{
      "IN_DROPS",
      "FIFO_ERRORS",
      "PKTS_SENT",
      "CORR_BYTES",
      "CORR_BITS",
      "UNCORR_PKTS",
      "RING_DROPS",
      "DEINT_LOST"
  };

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic in_drop_valid, fifo_err_valid, rs_valid, rs_fail, ring_drop_valid, sent_valid, lost_valid;
  chan_t in_drop_chan, fifo_err_chan, rs_chan, ring_drop_chan, sent_chan, lost_chan;
  logic [3:0] rs_bytes, lost_count;
  logic [6:0] rs_bits;
  logic snapshot, snapshot_clear, read;
  logic [CH_W-1:0] snapshot_chan, read_chan;
  logic [NUM_COUNTERS-1:0][CNT_W-1:0] read_snap;
  logic [NUM_COUNTERS-1:0] event_valid;
  chan_t [NUM_COUNTERS-1:0] event_chan;
  logic [NUM_CHANNELS-1:0] saturated;

  dh_ctrl_count #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_in_drop_valid  (in_drop_valid),
      .i_in_drop_chan   (in_drop_chan),
      .i_fifo_err_valid (fifo_err_valid),
      .i_fifo_err_chan  (fifo_err_chan),
      .i_rs_valid       (rs_valid),
      .i_rs_chan        (rs_chan),
      .i_rs_fail        (rs_fail),
      .i_rs_bytes       (rs_bytes),
      .i_rs_bits        (rs_bits),
      .i_ring_drop_valid(ring_drop_valid),
      .i_ring_drop_chan (ring_drop_chan),
      .i_sent_valid     (sent_valid),
      .i_sent_chan      (sent_chan),
      .i_lost_valid     (lost_valid),
      .i_lost_chan      (lost_chan),
      .i_lost_count     (lost_count),
      .i_snapshot       (snapshot),
      .i_snapshot_clear (snapshot_clear),
      .i_snapshot_chan  (snapshot_chan),
      .i_read           (read),
      .i_read_chan      (read_chan),
      .o_read_snap      (read_snap),
      .o_event_valid    (event_valid),
      .o_event_chan     (event_chan),
      .o_saturated      (saturated)
  );

  // MODEL
  // Live counters and snapshots per channel, and the events registered at
  // the last edge, which land in the live counters at the next one.
  longint live[NUM_CHANNELS][NUM_COUNTERS];
  longint snap[NUM_CHANNELS][NUM_COUNTERS];
  bit snapped[NUM_CHANNELS];
  bit pending_valid[NUM_COUNTERS];
  int pending_chan[NUM_COUNTERS];
  longint pending_inc[NUM_COUNTERS];
  bit read_due = 0;
  int read_due_chan;

  int errors = 0;
  longint cycle = 0;
  int reads_checked = 0;
  int saturating[NUM_COUNTERS];  // increments that reach the limit exactly
  int lost_at_limit[NUM_COUNTERS];  // increments above zero made at the limit
  int clear_with_event = 0;  // CLEAR snapshots meeting a landing event of their channel
  int snap_with_event = 0;

  function automatic longint add_saturated(longint count, longint inc);
    return count + inc > MAX ? MAX : count + inc;
  endfunction

  function automatic void model_reset();
    foreach (live[c, k]) begin
      live[c][k] = 0;
      snap[c][k] = 0;
    end
    foreach (snapped[c]) snapped[c] = 0;
    foreach (pending_valid[k]) pending_valid[k] = 0;
    read_due = 0;
  endfunction

  // Base of a landing event's sum: a CLEAR snapshot of its channel in the
  // same cycle restarts the counter from zero.
  function automatic longint landing_base(int k);
    int c;
    c = pending_chan[k];
    return (snapshot && snapshot_clear && int'(snapshot_chan) == c) ? 0 : live[c][k];
  endfunction

  // CHECKS AND MODEL STEP AT EACH EDGE
  // Everything is read before the edge's updates, since the DUT's registers
  // take their new values in the NBA region.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      model_reset();
    end else begin
      logic [NUM_CHANNELS-1:0] expect_saturated;
      expect_saturated = '0;
      for (int k = 0; k < NUM_COUNTERS; k++) begin
        if (event_valid[k] !== pending_valid[k] ||
            (pending_valid[k] && int'(event_chan[k]) !== pending_chan[k])) begin
          errors++;
          if (errors < 20)
            $error(
                "cycle %0d: %s event valid %b channel %0d, model %b channel %0d",
                cycle,
                NAMES[k],
                event_valid[k],
                event_chan[k],
                pending_valid[k],
                pending_chan[k]
            );
        end
        if (pending_valid[k] && add_saturated(landing_base(k), pending_inc[k]) == MAX)
          expect_saturated[pending_chan[k]] = 1'b1;
      end
      if (saturated !== expect_saturated) begin
        errors++;
        if (errors < 20)
          $error("cycle %0d: o_saturated %b, model %b", cycle, saturated, expect_saturated);
      end

      if (read_due) begin
        reads_checked++;
        for (int k = 0; k < NUM_COUNTERS; k++) begin
          longint expected;
          expected = snapped[read_due_chan] ? snap[read_due_chan][k] : 0;
          if (longint'(read_snap[k]) != expected) begin
            errors++;
            if (errors < 20)
              $error(
                  "cycle %0d: channel %0d snapshot %s reads %0d, model %0d",
                  cycle,
                  read_due_chan,
                  NAMES[k],
                  read_snap[k],
                  expected
              );
          end
        end
      end
      read_due = read;
      read_due_chan = int'(read_chan);

      // snapshot of the counts before this edge's landing events
      if (snapshot) begin
        int c;
        c = int'(snapshot_chan);
        snapped[c] = 1;
        for (int k = 0; k < NUM_COUNTERS; k++) begin
          snap[c][k] = live[c][k];
          if (pending_valid[k] && pending_chan[k] == c) begin
            if (snapshot_clear) clear_with_event++;
            else snap_with_event++;
          end
        end
      end

      for (int k = 0; k < NUM_COUNTERS; k++) begin
        if (pending_valid[k]) begin
          int c;
          longint base;
          c = pending_chan[k];
          base = landing_base(k);
          if (base + pending_inc[k] == MAX) saturating[k]++;
          if (base == MAX && pending_inc[k] > 0) lost_at_limit[k]++;
          live[c][k] = add_saturated(base, pending_inc[k]);
        end
      end
      if (snapshot && snapshot_clear)
        for (int k = 0; k < NUM_COUNTERS; k++)
        if (!(pending_valid[k] && pending_chan[k] == int'(snapshot_chan)))
          live[int'(snapshot_chan)][k] = 0;

      pending_valid[CNT_IN_DROPS] = in_drop_valid;
      pending_chan[CNT_IN_DROPS] = int'(in_drop_chan);
      pending_inc[CNT_IN_DROPS] = 1;
      pending_valid[CNT_FIFO_ERRORS] = fifo_err_valid;
      pending_chan[CNT_FIFO_ERRORS] = int'(fifo_err_chan);
      pending_inc[CNT_FIFO_ERRORS] = 1;
      pending_valid[CNT_PKTS_SENT] = sent_valid;
      pending_chan[CNT_PKTS_SENT] = int'(sent_chan);
      pending_inc[CNT_PKTS_SENT] = 1;
      pending_valid[CNT_CORR_BYTES] = rs_valid && !rs_fail;
      pending_chan[CNT_CORR_BYTES] = int'(rs_chan);
      pending_inc[CNT_CORR_BYTES] = longint'(rs_bytes);
      pending_valid[CNT_CORR_BITS] = rs_valid && !rs_fail;
      pending_chan[CNT_CORR_BITS] = int'(rs_chan);
      pending_inc[CNT_CORR_BITS] = longint'(rs_bits);
      pending_valid[CNT_UNCORR_PKTS] = rs_valid && rs_fail;
      pending_chan[CNT_UNCORR_PKTS] = int'(rs_chan);
      pending_inc[CNT_UNCORR_PKTS] = 1;
      pending_valid[CNT_RING_DROPS] = ring_drop_valid;
      pending_chan[CNT_RING_DROPS] = int'(ring_drop_chan);
      pending_inc[CNT_RING_DROPS] = 1;
      // a report of zero packets is no event
      pending_valid[CNT_DEINT_LOST] = lost_valid && lost_count != 0;
      pending_chan[CNT_DEINT_LOST] = int'(lost_chan);
      pending_inc[CNT_DEINT_LOST] = longint'(lost_count);
    end
  end

  // STIMULUS
  // Inputs change at the falling edge. The counted channel of a deposit
  // gets most of the traffic for a while, so its counter crosses the limit.
  int focus_chan = 0;

  function automatic chan_t pick_chan();
    return chan_t'($urandom_range(99) < 60 ? focus_chan : $urandom_range(NUM_CHANNELS - 1));
  endfunction

  task automatic drive_idle();
    {in_drop_valid, fifo_err_valid, rs_valid, rs_fail, ring_drop_valid, sent_valid, lost_valid} = '0;
    {in_drop_chan, fifo_err_chan, rs_chan, ring_drop_chan, sent_chan, lost_chan} = '0;
    rs_bytes = '0;
    rs_bits = '0;
    lost_count = '0;
    {snapshot, snapshot_clear, read} = '0;
    snapshot_chan = '0;
    read_chan = '0;
  endtask

  task automatic drive_random();
    in_drop_valid = $urandom_range(99) < 50;
    in_drop_chan = pick_chan();
    fifo_err_valid = $urandom_range(99) < 30;
    fifo_err_chan = pick_chan();
    rs_valid = $urandom_range(99) < 40;
    rs_chan = pick_chan();
    rs_fail = $urandom_range(99) < 30;
    rs_bytes = 4'($urandom_range(8));
    rs_bits = 7'($urandom_range(64));
    ring_drop_valid = $urandom_range(99) < 30;
    ring_drop_chan = pick_chan();
    sent_valid = $urandom_range(99) < 40;
    sent_chan = pick_chan();
    lost_valid = $urandom_range(99) < 30;
    lost_chan = pick_chan();
    lost_count = 4'($urandom_range(15));
    // a snapshot and a read never share a cycle, as in the register file
    snapshot = $urandom_range(99) < 4;
    snapshot_clear = $urandom_range(99) < 40;
    snapshot_chan = CH_W'($urandom_range(99) < 50 ? focus_chan : $urandom_range(NUM_CHANNELS - 1));
    read = !snapshot && $urandom_range(99) < 20;
    read_chan = CH_W'($urandom_range(NUM_CHANNELS - 1));
  endtask

  // A count a little below the limit, or at it, put straight into the live
  // counter's storage and into the model. It never lowers the count, which
  // the unit's own assertion forbids outside a CLEAR.
  task automatic deposit();
    int c, k;
    longint value;
    c = $urandom_range(NUM_CHANNELS - 1);
    k = $urandom_range(NUM_COUNTERS - 1);
    value = $urandom_range(99) < 15 ? MAX : MAX - longint'($urandom_range(40));
    if (value < live[c][k]) value = live[c][k];
    u_dut.count_r[c][k] = CNT_W'(value);
    live[c][k] = value;
    focus_chan = c;
  endtask

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    foreach (saturating[k]) begin
      saturating[k] = 0;
      lost_at_limit[k] = 0;
    end
    drive_idle();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    for (int t = 0; t < CYCLES; t++) begin
      @(negedge clk);
      if (t == RESET_AT) begin
        drive_idle();
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
      end
      if (t % DEPOSIT_EVERY == 0 && t > 20) deposit();
      drive_random();
    end
    @(negedge clk);
    drive_idle();
    repeat (4) @(negedge clk);

    $display(
        "%0d cycles, %0d snapshot reads checked, %0d CLEAR and %0d plain snapshots met a landing event",
        cycle, reads_checked, clear_with_event, snap_with_event);
    for (int k = 0; k < NUM_COUNTERS; k++) begin
      $display("%s: %0d increments reaching the limit exactly, %0d made at the limit", NAMES[k],
               saturating[k], lost_at_limit[k]);
      if (saturating[k] == 0 || lost_at_limit[k] == 0) begin
        errors++;
        $error("%s: the limit was not reached both ways", NAMES[k]);
      end
    end
    if (clear_with_event == 0 || snap_with_event == 0) begin
      errors++;
      $error("no snapshot met a landing event of its channel");
    end
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
