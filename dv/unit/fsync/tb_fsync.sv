// Frame sync against packet streams free of false sync patterns, at every bit alignment.
module tb_fsync;
  import dh_pkg::*;

  localparam int NUM_CHANNELS = 2;
  localparam int PKT_BITS = 8 * PKT_BYTES;
  localparam int SEND_PERCENT = 85;  // symbol opportunities taken
  localparam int WIDE_TRIALS = 10;  // 10-bit symbols, one per offset
  localparam int NARROW_TRIALS = 3;  // per width of 4 to 8 bits
  localparam int GAP_CYCLES = 40;
  localparam logic [7:0] SYNC_BYTE = 8'h47;
  localparam logic [7:0] SYNC_BYTE_INV = 8'hB8;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic  [NUM_CHANNELS-1:0] restart;
  logic  [NUM_CHANNELS-1:0] trial_restart;
  logic  [NUM_CHANNELS-1:0] held_restart;
  live_t [NUM_CHANNELS-1:0] live;
  logic                     sym_valid;
  sym_t                     sym;
  logic                     byte_valid;
  byte_t                    out_byte;
  logic  [NUM_CHANNELS-1:0] lock;

  dh_fsync #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_restart   (restart),
      .i_live      (live),
      .i_sym_valid (sym_valid),
      .i_sym       (sym),
      .o_byte_valid(byte_valid),
      .o_byte      (out_byte),
      .o_lock      (lock)
  );

  // STREAMS AND EXPECTED BYTES
  bit           stream_bits              [NUM_CHANNELS] [$];
  logic   [7:0] stream_bytes             [NUM_CHANNELS] [$];
  byte_t        expected                 [NUM_CHANNELS] [$];
  byte_t        received                 [NUM_CHANNELS] [$];
  int           feed_pos                 [NUM_CHANNELS];
  int           feed_end                 [NUM_CHANNELS];
  bit           feeding                  [NUM_CHANNELS];
  int           nbits;
  int           errors = 0;
  longint       cycle = 0;
  longint       last_byte_cycle = -100;
  longint       restart_cycle = -1;
  int           restart_chan = -1;
  int           restart_seen = 0;
  logic   [7:0] held_data;
  int           two_byte_symbols = 0;
  int           second_checks_open = 0;
  int           second_checks_failed = 0;
  int           first_checks_failed = 0;

  // A window of eight bits that reads as a sync byte anywhere but at the end
  // of a placed sync byte would make the frame sync's own choice depend on
  // the search rules, so such streams are never built.
  function automatic bit clean(logic [14:0] tail, logic [15:0] bits, int count, bit sync_end);
    logic [14:0] shift = tail;
    for (int k = count - 1; k >= 0; k--) begin
      shift = {shift[13:0], bits[k]};
      if ((shift[7:0] == SYNC_BYTE || shift[7:0] == SYNC_BYTE_INV) && !(sync_end && k == 0)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic [14:0] push(logic [14:0] tail, logic [15:0] bits, int count);
    logic [14:0] shift = tail;
    for (int k = count - 1; k >= 0; k--) shift = {shift[13:0], bits[k]};
    return shift;
  endfunction

  task automatic add_bits(int c, logic [7:0] value, int count);
    for (int k = count - 1; k >= 0; k--) stream_bits[c].push_back(value[k]);
  endtask

  // One channel's stream: offset junk bits, then packets 0 to count - 1 with
  // group starts from packet first_inv and corrupted sync bytes at
  // packets corrupt_at to corrupt_at + corrupt_count - 1. The group start at
  // packet plain_at, if any, carries 0x47.
  task automatic build_stream(int c, int offset, int first_inv, int count, int corrupt_at,
                              int corrupt_count, int plain_at);
    logic [14:0] tail;
    logic [ 7:0] value;
    logic [ 7:0] sync_value[$];
    bit          sync_true [$];
    stream_bits[c].delete();
    stream_bytes[c].delete();
    for (int p = 0; p <= count; p++) begin
      bit group_start = (p - first_inv) % 8 == 0 && p >= first_inv;
      sync_value.push_back((group_start && p != plain_at) ? SYNC_BYTE_INV : SYNC_BYTE);
      sync_true.push_back(!(p >= corrupt_at && p < corrupt_at + corrupt_count));
    end

    // Junk ahead of packet 0, redrawn until packet 0's sync byte stands alone
    do begin
      stream_bits[c].delete();
      tail = '0;
      for (int k = 0; k < offset; k++) begin
        bit b = 1'($urandom);
        if (!clean(tail, 16'(b), 1, 1'b0)) b = !b;
        stream_bits[c].push_back(b);
        tail = push(tail, 16'(b), 1);
      end
    end while (!clean(
        tail, 16'(sync_value[0]), 8, 1'b1
    ));

    for (int p = 0; p < count + 1; p++) begin
      // Sync byte, or a corrupted one that reads as payload
      if (sync_true[p]) begin
        value = sync_value[p];
      end else begin
        do value = 8'($urandom); while (!clean(tail, 16'(value), 8, 1'b0));
      end
      add_bits(c, value, 8);
      stream_bytes[c].push_back(value);
      tail = push(tail, 16'(value), 8);

      for (int k = 1; k < PKT_BYTES; k++) begin
        if (k == PKT_BYTES - 1 && p < count && sync_true[p+1]) begin
          do value = 8'($urandom); while (!clean(tail, {value, sync_value[p+1]}, 16, 1'b1));
        end else if (k == PKT_BYTES - 1 && p < count) begin
          do value = 8'($urandom);
              while (!clean(tail, 16'(value), 8, 1'b0) ||
                     !clean(push(tail, 16'(value), 8), 16'(sync_value[p+1]), 8, 1'b1));
        end else begin
          do value = 8'($urandom); while (!clean(tail, 16'(value), 8, 1'b0));
        end
        add_bits(c, value, 8);
        stream_bytes[c].push_back(value);
        tail = push(tail, 16'(value), 8);
      end
    end
  endtask

  task automatic expect_bytes(int c, int first, int last, int first_inv);
    byte_t item;
    for (int i = first; i <= last; i++) begin
      item.chan  = chan_t'(c);
      item.epoch = '0;
      item.sop   = (i % PKT_BYTES == 0);
      item.group = 3'((i / PKT_BYTES - first_inv) % 8);
      item.data  = stream_bytes[c][i];
      expected[c].push_back(item);
    end
  endtask

  // One trial: both channels restarted, then fed to the end of their streams.
  // The sync search finds packet 0 at once. Output opens at the second group
  // start, stops at the last of the corrupted sync bytes, and opens again
  // eight packets after the first group start behind them. With plain_start
  // the second group start carries 0x47, which clears the tentative group,
  // so output opens at the fourth group start instead.
  task automatic run_trial(int width, int offset[NUM_CHANNELS], bit restart_held, bit plain_start);
    int first_inv[NUM_CHANNELS];
    int plain_at[NUM_CHANNELS];
    int open_at[NUM_CHANNELS];
    int corrupt_at[NUM_CHANNELS];
    int misses[NUM_CHANNELS];
    int count[NUM_CHANNELS];
    int symbols;
    int complete;
    int reopen;
    string note = plain_start ? ", 0x47 at the second group start" : "";
    nbits = width;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      live[c].fsync_hits = 4'($urandom_range(0, 3));
      live[c].fsync_misses = 4'($urandom_range(0, 3));
      misses[c] = (live[c].fsync_misses == 0) ? 1 : int'(live[c].fsync_misses);
      first_inv[c] = $urandom_range(0, 7);
      plain_at[c] = plain_start ? first_inv[c] + 8 : -1;
      open_at[c] = first_inv[c] + (plain_start ? 24 : 8);
      corrupt_at[c] = open_at[c] + $urandom_range(1, 3);
      count[c] = corrupt_at[c] + misses[c] + 18;
      build_stream(c, offset[c], first_inv[c], count[c], corrupt_at[c], misses[c], plain_at[c]);
      symbols  = (offset[c] + PKT_BITS * count[c] + width - 1) / width;
      complete = (symbols * width - offset[c]) / 8;
      reopen   = corrupt_at[c] + misses[c];
      while ((reopen - first_inv[c]) % 8 != 0) reopen++;
      reopen += 8;
      expected[c].delete();
      received[c].delete();
      expect_bytes(c, open_at[c] * PKT_BYTES, (corrupt_at[c] + misses[c] - 1) * PKT_BYTES - 1,
                   first_inv[c]);
      expect_bytes(c, reopen * PKT_BYTES, complete - 1, first_inv[c]);
      feed_pos[c] = 0;
      feed_end[c] = symbols * width;
    end

    @(posedge clk);
    trial_restart <= '1;
    @(posedge clk);
    trial_restart <= '0;
    repeat (GAP_CYCLES) @(posedge clk);
    restart_chan  = restart_held ? 1 : -1;
    restart_cycle = -1;
    for (int c = 0; c < NUM_CHANNELS; c++) feeding[c] = 1'b1;
    wait (!feeding[0] && !feeding[1]);
    repeat (GAP_CYCLES) @(posedge clk);

    for (int c = 0; c < NUM_CHANNELS; c++) begin
      int limit = expected[c].size();
      if (restart_held && c == restart_chan) begin
        if (restart_cycle < 0) begin
          $error("trial %0d bits: no second byte of channel %0d was held to restart on", width, c);
          errors++;
        end
        limit = received[c].size();
        if (limit >= expected[c].size() || expected[c][limit].data != held_data) begin
          $error("trial %0d bits: the held byte is not the next one expected", width);
          errors++;
        end
      end
      if (received[c].size() != limit) begin
        $error("trial %0d bits, offset %0d: channel %0d sent %0d bytes, expected %0d", width,
               offset[c], c, received[c].size(), limit);
        errors++;
      end
      for (int i = 0; i < received[c].size() && i < limit; i++) begin
        if (received[c][i] != expected[c][i]) begin
          $error("trial %0d bits, offset %0d: channel %0d byte %0d is %p, expected %p", width,
                 offset[c], c, i, received[c][i], expected[c][i]);
          errors++;
          break;
        end
      end
      if (!(restart_held && c == restart_chan) && !lock[c]) begin
        $error("trial %0d bits: channel %0d not locked at the end", width, c);
        errors++;
      end
    end
    $display("trial %0d bits%s, offsets %0d and %0d: %0d and %0d bytes", width, note, offset[0],
             offset[1], received[0].size(), received[1].size());
  endtask

  // SYMBOL SOURCE
  // Slots of 16 beats per channel in turn, a symbol at most on every other
  // beat, as the equalizer sweeps.
  always @(posedge clk) begin
    int c;
    logic [SYM_BITS_W-1:0] bits;
    cycle <= cycle + 1;
    sym_valid <= 1'b0;
    c = int'((cycle / (BEAT_CYCLES * SLOT_BEATS)) % NUM_CHANNELS);
    if (cycle % (2 * BEAT_CYCLES) == BEAT_CYCLES && feeding[c]) begin
      if (feed_pos[c] >= feed_end[c] || c == restart_chan && restart_cycle >= 0) begin
        feeding[c] = 1'b0;
      end else if ($urandom_range(0, 99) < SEND_PERCENT) begin
        bits = '0;
        for (int k = 0; k < nbits; k++)
        bits = {bits[SYM_BITS_W-2:0], stream_bits[c][feed_pos[c]+k]};
        feed_pos[c] += nbits;
        sym_valid <= 1'b1;
        sym.chan  <= chan_t'(c);
        sym.epoch <= '0;
        sym.nbits <= SYM_NBITS_W'(nbits);
        sym.bits  <= bits;
      end
    end
  end

  // RESTART WHILE A SECOND BYTE IS HELD
  assign restart = trial_restart | held_restart;

  always @(posedge clk) begin
    if (!rst_n) begin
      held_restart <= '0;
    end else if (restart_chan >= 0 && restart_cycle < 0 && u_dut.hold_valid_r &&
        int'(u_dut.hold_r.chan) == restart_chan && received[restart_chan].size() > 300) begin
      restart_cycle = cycle;
      held_data = u_dut.hold_r.data;
      held_restart[restart_chan] <= 1'b1;
    end else begin
      held_restart <= '0;
    end
  end

  // OUTPUT MONITOR
  always @(posedge clk) begin
    if (rst_n && byte_valid) begin
      if (cycle - last_byte_cycle < BEAT_CYCLES) begin
        $error("bytes %0d cycles apart", cycle - last_byte_cycle);
        errors++;
      end
      last_byte_cycle = cycle;
      if (int'(out_byte.chan) == restart_chan && restart_cycle >= 0 && cycle > restart_cycle + 1) begin
        $error("byte of channel %0d after its restart", restart_chan);
        errors++;
      end
      received[out_byte.chan].push_back(out_byte);
    end
    if (rst_n && u_dut.s1_valid_r) begin
      if (u_dut.emit && u_dut.emit_second) two_byte_symbols++;
      if (u_dut.check_second && u_dut.emit_second) second_checks_open++;
      if (u_dut.check_second && u_dut.hunt) second_checks_failed++;
      if (u_dut.check_first && u_dut.hunt) first_checks_failed++;
    end
  end

  // SEQUENCE
  initial begin
    int offset[NUM_CHANNELS];
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    trial_restart = '0;
    live = '0;
    feeding[0] = 1'b0;
    feeding[1] = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    for (int t = 0; t < WIDE_TRIALS; t++) begin
      offset[0] = t;
      offset[1] = (t + 5) % 10;
      run_trial(10, offset, 1'b0, 1'b0);
    end
    for (int width = 4; width <= 8; width++) begin
      for (int t = 0; t < NARROW_TRIALS; t++) begin
        offset[0] = $urandom_range(0, width - 1);
        offset[1] = $urandom_range(0, width - 1);
        run_trial(width, offset, 1'b0, 1'b0);
      end
    end

    // Group start without its inverted sync byte while the group is tentative
    offset[0] = 2;
    offset[1] = 7;
    run_trial(10, offset, 1'b0, 1'b1);
    offset[0] = $urandom_range(0, 5);
    offset[1] = $urandom_range(0, 5);
    run_trial(6, offset, 1'b0, 1'b1);

    offset[0] = 3;
    offset[1] = 6;
    run_trial(10, offset, 1'b1, 1'b0);

    $display("10-bit symbols: %0d with two bytes, %0d second bytes opening a packet",
             two_byte_symbols, second_checks_open);
    $display("failed checks: %0d on a first byte, %0d on a second byte", first_checks_failed,
             second_checks_failed);
    if (two_byte_symbols == 0 || second_checks_open == 0 || second_checks_failed == 0 ||
        first_checks_failed == 0) begin
      $error("a case of the two-byte path was not reached");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
