module tb_rs;
  import dh_pkg::pkt_desc_t;

  localparam int N = 204;
  localparam int MAX_VECTORS = 4096;
  localparam int LATENCY_BASE = 267;  // last byte to done, empty decoder, fix ready high
  localparam int WATCHDOG_CYCLES = 3000;  // outstanding packets without a done
  localparam int SUSTAINED_PACKETS = 300;
  localparam string KIND_NAMES[4] = '{
      "random errors",
      "another codeword",
      "random packet",
      "shortened-part root"
  };

  // VECTORS
  logic      [7:0] received    [MAX_VECTORS] [N];
  logic      [7:0] expected    [MAX_VECTORS] [N];
  int              kind_of     [MAX_VECTORS];
  int              injected_of [MAX_VECTORS];
  bit              fail_of     [MAX_VECTORS];
  int              bytes_of    [MAX_VECTORS];
  int              bits_of     [MAX_VECTORS];
  int              num_vectors;

  // DUT
  logic            clk;
  logic            rst_n;
  logic            in_valid;
  logic            in_ready;
  logic      [7:0] in_data;
  logic            in_sop;
  pkt_desc_t       in_desc;
  logic            fix_valid;
  logic            fix_ready;
  pkt_desc_t       fix_desc;
  logic      [7:0] fix_pos;
  logic      [7:0] fix_mask;
  logic            done_valid;
  pkt_desc_t       done_desc;
  logic            done_fail;
  logic      [3:0] done_bytes;
  logic      [6:0] done_bits;

  dh_rs u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_in_valid  (in_valid),
      .o_in_ready  (in_ready),
      .i_in_data   (in_data),
      .i_in_sop    (in_sop),
      .i_in_desc   (in_desc),
      .o_fix_valid (fix_valid),
      .i_fix_ready (fix_ready),
      .o_fix_desc  (fix_desc),
      .o_fix_pos   (fix_pos),
      .o_fix_mask  (fix_mask),
      .o_done_valid(done_valid),
      .o_done_desc (done_desc),
      .o_done_fail (done_fail),
      .o_done_bytes(done_bytes),
      .o_done_bits (done_bits)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // TEST STATE
  typedef struct {
    int        vector;
    pkt_desc_t desc;
    longint    last_cycle;
  } flight_t;

  flight_t       flight_q        [$];
  longint        cycle;
  int            errors;
  int            checked;
  int            ready_percent;
  bit            check_latency;
  bit            check_rate;
  int            in_vector;
  longint        sop_cycle;
  longint        last_byte_cycle;
  int            stalls;
  int            latency_min;
  int            latency_max;
  int            idle_cycles;
  int            fixes_seen;
  int            last_pos;
  logic    [7:0] work            [N];
  bit            work_loaded;
  bit            byte_taken;
  int            decided         [4] [2];  // kind, failed

  // FIELD MODEL
  // Kept apart from the design: bit-serial product and a plain syndrome check.
  function automatic logic [7:0] model_mul(logic [7:0] a, logic [7:0] b);
    logic [7:0] product = '0;
    for (int i = 7; i >= 0; i--) begin
      product = {product[6:0], 1'b0} ^ (product[7] ? 8'h1D : 8'h00);
      if (b[i]) product ^= a;
    end
    return product;
  endfunction

  function automatic bit model_is_codeword(logic [7:0] word[N]);
    logic [7:0] root = 8'h01;
    for (int j = 0; j < 16; j++) begin
      logic [7:0] value = '0;
      for (int i = 0; i < N; i++) value = model_mul(value, root) ^ word[i];
      if (value != '0) return 1'b0;
      root = model_mul(root, 8'h02);
    end
    return 1'b1;
  endfunction

  function automatic int popcount(logic [7:0] value);
    int count = 0;
    for (int i = 0; i < 8; i++) count += int'(value[i]);
    return count;
  endfunction

  // VECTOR FILE
  task automatic load_vectors(string path);
    int fd;
    int code;
    int value;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open vector file %s", path);
    code = $fscanf(fd, "%d", num_vectors);
    if (code != 1 || num_vectors < 1 || num_vectors > MAX_VECTORS) begin
      $fatal(1, "bad vector count in %s", path);
    end
    for (int v = 0; v < num_vectors; v++) begin
      int fail_field;
      code = $fscanf(fd, "%d %d %d %d %d", kind_of[v], injected_of[v], fail_field, bytes_of[v],
                     bits_of[v]);
      if (code != 5 || kind_of[v] < 0 || kind_of[v] > 3) $fatal(1, "vector %0d: bad header", v);
      fail_of[v] = (fail_field != 0);
      for (int i = 0; i < N; i++) begin
        code = $fscanf(fd, "%h", value);
        if (code != 1) $fatal(1, "vector %0d: short received packet", v);
        received[v][i] = 8'(value);
      end
      for (int i = 0; i < N; i++) begin
        code = $fscanf(fd, "%h", value);
        if (code != 1) $fatal(1, "vector %0d: short expected packet", v);
        expected[v][i] = 8'(value);
      end
    end
    $fclose(fd);
  endtask

  // DRIVER
  // Inputs change on the falling edge, and the monitor tells at the rising edge
  // whether the byte was taken. Reading o_in_ready here instead would race with
  // a reset released in the same time step.
  task automatic send_packet(int vector, pkt_desc_t desc, int gap_percent, int stop = N);
    for (int i = 0; i < stop; i++) begin
      while (gap_percent > 0 && $urandom_range(
          99
      ) < gap_percent) begin
        in_valid = 1'b0;
        in_sop   = 1'b0;
        @(negedge clk);
      end
      in_valid  = 1'b1;
      in_data   = received[vector][i];
      in_sop    = (i == 0);
      in_desc   = desc;
      in_vector = vector;
      do @(negedge clk); while (!byte_taken);
    end
    in_valid = 1'b0;
    in_sop   = 1'b0;
  endtask

  function automatic pkt_desc_t random_desc();
    pkt_desc_t desc;
    desc = pkt_desc_t'($urandom());
    return desc;
  endfunction

  task automatic wait_drained();
    while (flight_q.size() != 0) @(negedge clk);
    repeat (4) @(negedge clk);
  endtask

  task automatic apply_reset(int cycles);
    rst_n    = 1'b0;
    in_valid = 1'b0;
    in_sop   = 1'b0;
    repeat (cycles) @(negedge clk);
    flight_q.delete();
    work_loaded = 1'b0;
    fixes_seen  = 0;
    last_pos    = -1;
    rst_n = 1'b1;
  endtask

  // FIX READY
  always @(negedge clk) begin
    fix_ready = ($urandom_range(99) < ready_percent);
  end

  // MONITOR
  always @(posedge clk) begin
    cycle <= cycle + 1;
    byte_taken = rst_n && in_valid && in_ready;
    if (!rst_n) begin
      if (in_ready || fix_valid || done_valid) begin
        $error("handshake active during reset");
        errors++;
      end
      idle_cycles <= 0;
    end else begin
      // accepted bytes
      if (in_valid && in_ready) begin
        if (in_sop) begin
          if (check_rate && sop_cycle >= 0 && cycle - sop_cycle != longint'(N)) stalls++;
          sop_cycle <= cycle;
          flight_q.push_back('{vector: in_vector, desc: in_desc, last_cycle: -1});
        end
      end
      if (check_rate && in_valid && !in_ready) stalls++;
      if (in_valid && in_ready && !in_sop && flight_q.size() != 0) begin
        flight_q[$].last_cycle = cycle;
      end

      // corrections
      if (fix_valid && fix_ready) begin
        if (flight_q.size() == 0) begin
          $error("fix with no packet in flight");
          errors++;
        end else begin
          if (!work_loaded) begin
            work = received[flight_q[0].vector];
            work_loaded = 1'b1;
          end
          if (fix_desc != flight_q[0].desc) begin
            $error("fix descriptor %h, expected %h", fix_desc, flight_q[0].desc);
            errors++;
          end
          if (int'(fix_pos) >= N || int'(fix_pos) <= last_pos || fix_mask == '0) begin
            $error("fix at %0d mask %h after position %0d", fix_pos, fix_mask, last_pos);
            errors++;
          end else begin
            work[fix_pos] ^= fix_mask;
          end
          last_pos = int'(fix_pos);
          fixes_seen++;
        end
      end

      // packet done
      if (done_valid) begin
        idle_cycles <= 0;
        if (flight_q.size() == 0) begin
          $error("done with no packet in flight");
          errors++;
        end else begin
          flight_t head;
          int bits;
          head = flight_q.pop_front();
          if (!work_loaded) work = received[head.vector];
          bits = 0;
          for (int i = 0; i < N; i++) bits += popcount(work[i] ^ received[head.vector][i]);
          if (done_desc != head.desc) begin
            $error("done descriptor %h, expected %h", done_desc, head.desc);
            errors++;
          end
          if (done_fail != fail_of[head.vector]) begin
            $error("vector %0d (kind %0d, %0d errors): fail %0d, reedsolo says %0d", head.vector,
                   kind_of[head.vector], injected_of[head.vector], done_fail, fail_of[head.vector]);
            errors++;
          end else if (done_fail) begin
            if (fixes_seen != 0 || done_bytes != 0 || done_bits != 0) begin
              $error("vector %0d: failed packet with %0d fixes, bytes %0d, bits %0d", head.vector,
                     fixes_seen, done_bytes, done_bits);
              errors++;
            end
          end else begin
            if (work != expected[head.vector] || !model_is_codeword(work)) begin
              $error("vector %0d (kind %0d, %0d errors): corrected packet differs", head.vector,
                     kind_of[head.vector], injected_of[head.vector]);
              errors++;
            end
            if (int'(done_bytes) != fixes_seen || int'(done_bytes) != bytes_of[head.vector]
                || int'(done_bits) != bits || int'(done_bits) != bits_of[head.vector]) begin
              $error("vector %0d: bytes %0d bits %0d, fixes %0d, expected %0d and %0d",
                     head.vector, done_bytes, done_bits, fixes_seen, bytes_of[head.vector],
                     bits_of[head.vector]);
              errors++;
            end
          end
          if (check_latency) begin
            int latency;
            latency = int'(cycle - head.last_cycle);
            if (latency != LATENCY_BASE + int'(done_bytes)) begin
              $error("latency %0d, expected %0d", latency, LATENCY_BASE + int'(done_bytes));
              errors++;
            end
            if (latency < latency_min) latency_min = latency;
            if (latency > latency_max) latency_max = latency;
          end
          decided[kind_of[head.vector]][done_fail]++;
          checked++;
        end
        work_loaded = 1'b0;
        fixes_seen  = 0;
        last_pos    = -1;
      end else if (flight_q.size() != 0) begin
        idle_cycles <= idle_cycles + 1;
        if (idle_cycles > WATCHDOG_CYCLES) begin
          $fatal(1, "watchdog: no packet done for %0d cycles with %0d in flight", idle_cycles,
                 flight_q.size());
        end
      end else begin
        idle_cycles <= 0;
      end
    end
  end

  // SEQUENCE
  initial begin
    string path;
    int seed;
    int vector;
    int checked_before;

    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors=FILE");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    load_vectors(path);

    cycle         = 0;
    errors        = 0;
    checked       = 0;
    stalls        = 0;
    sop_cycle     = -1;
    latency_min   = 1 << 30;
    latency_max   = 0;
    idle_cycles   = 0;
    fixes_seen    = 0;
    last_pos      = -1;
    work_loaded   = 1'b0;
    byte_taken    = 1'b0;
    check_latency = 1'b0;
    check_rate    = 1'b0;
    ready_percent = 100;
    in_valid      = 1'b0;
    in_sop        = 1'b0;
    in_data       = '0;
    in_desc       = '0;
    in_vector     = 0;
    rst_n         = 1'b0;
    decided       = '{default: 0};

    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // isolated packets, exact latency
    check_latency = 1'b1;
    for (int v = 0; v < 40; v++) begin
      send_packet(v, random_desc(), 0);
      wait_drained();
    end
    check_latency = 1'b0;
    $display("latency from last byte to done: %0d to %0d cycles", latency_min, latency_max);

    // every vector, gaps and backpressure
    ready_percent = 60;
    for (int v = 0; v < num_vectors; v++) begin
      send_packet(v, random_desc(), ($urandom_range(1) == 0) ? 0 : 20);
    end
    wait_drained();
    $display("all %0d vectors checked with gaps and backpressure, %0d packets so far", num_vectors,
             checked);

    // sustained rate, first with exact latency, then under backpressure
    for (int run = 0; run < 2; run++) begin
      int packets;
      packets        = (run == 0) ? 40 : SUSTAINED_PACKETS;
      ready_percent  = (run == 0) ? 100 : 50;
      check_latency  = (run == 0);
      check_rate     = 1'b1;
      stalls         = 0;
      sop_cycle      = -1;
      checked_before = checked;
      for (int p = 0; p < packets; p++) begin
        send_packet($urandom_range(num_vectors - 1), random_desc(), 0);
      end
      check_rate = 1'b0;
      if (stalls != 0) begin
        $error("sustained run: %0d cycles lost against one packet per %0d cycles", stalls, N);
        errors++;
      end
      wait_drained();
      check_latency = 1'b0;
      $display("sustained run at %0d %% fix ready: %0d packets back to back, %0d lost cycles",
               ready_percent, checked - checked_before, stalls);
    end
    $display("latency from last byte to done: %0d to %0d cycles", latency_min, latency_max);

    // corrections held back until the input stops at a packet boundary
    ready_percent = 0;
    stalls = 0;
    check_rate = 1'b1;
    checked_before = checked;
    fork
      begin
        for (int p = 0; p < 8; p++) begin
          do
          vector = $urandom_range(num_vectors - 1);
          while (fail_of[vector] || bytes_of[vector] == 0);
          send_packet(vector, random_desc(), 0);
        end
      end
      begin
        repeat (1500) @(negedge clk);
        ready_percent = 100;
      end
    join
    check_rate = 1'b0;
    wait_drained();
    if (stalls == 0 || checked - checked_before != 8) begin
      $error("held corrections: input stalled %0d cycles, %0d of 8 packets done", stalls,
             checked - checked_before);
      errors++;
    end
    $display("held corrections: input stopped for %0d cycles, all 8 packets done", stalls);

    // reset in mid-packet with packets in flight, then a packet in the first cycle after it
    ready_percent = 30;
    for (int trial = 0; trial < 8; trial++) begin
      for (int p = 0; p < 2; p++) send_packet($urandom_range(num_vectors - 1), random_desc(), 0);
      send_packet($urandom_range(num_vectors - 1), random_desc(), 0, $urandom_range(1, N - 1));
      apply_reset($urandom_range(1, 6));
      checked_before = checked;
      for (int p = 0; p < 3; p++) send_packet($urandom_range(num_vectors - 1), random_desc(), 0);
      wait_drained();
      if (checked - checked_before != 3) begin
        $error("after reset %0d of 3 packets completed", checked - checked_before);
        errors++;
      end
    end
    $display("reset in mid-packet: 8 trials passed their following packets");

    // a two-cycle reset at every cycle from a packet's last byte to its done,
    // so that every decoding step is cut once, then one packet after it
    ready_percent = 100;
    for (int delay = 0; delay <= LATENCY_BASE + 8; delay++) begin
      send_packet($urandom_range(num_vectors - 1), random_desc(), 0);
      repeat (delay) @(negedge clk);
      apply_reset(2);
      checked_before = checked;
      send_packet($urandom_range(num_vectors - 1), random_desc(), 0);
      wait_drained();
      if (checked - checked_before != 1) begin
        $error("reset %0d cycles after the last byte: %0d packets done, expected 1", delay,
               checked - checked_before);
        errors++;
      end
    end
    $display("reset while decoding: %0d trials passed their following packet", LATENCY_BASE + 9);

    foreach (KIND_NAMES[k]) begin
      $display("%-22s corrected %4d, failed %4d", KIND_NAMES[k], decided[k][0], decided[k][1]);
    end
    if (errors != 0) $fatal(1, "rs unit test: %0d errors in %0d packets", errors, checked);
    $display("rs unit test: %0d packets checked, no errors", checked);
    $finish;
  end

endmodule
