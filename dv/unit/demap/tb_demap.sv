// Demapper with 6-bit decision rails against the decoding rule, at every order.
module tb_demap;
  import dh_pkg::*;

  localparam int NUM_CHANNELS = 2;
  localparam int ENTRIES = 1 << MAP_INDEX_W;
  localparam int DECISIONS_PER_ORDER = 3000;
  localparam int DEC_SPACING = 6;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic      [NUM_CHANNELS-1:0] restart;
  mode_t     [NUM_CHANNELS-1:0] mode;
  logic                         dec_valid;
  dec_t                         dec;
  logic                         sym_valid;
  sym_t                         sym;
  logic                         map_req;
  logic                         map_we;
  map_addr_t                    map_addr;
  logic      [ MAP_ENTRY_W-1:0] map_wdata;
  logic                         map_ack;
  logic      [ MAP_ENTRY_W-1:0] map_rdata;

  dh_demap #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_restart  (restart),
      .i_mode     (mode),
      .i_dec_valid(dec_valid),
      .i_dec      (dec),
      .o_sym_valid(sym_valid),
      .o_sym      (sym),
      .i_map_req  (map_req),
      .i_map_we   (map_we),
      .i_map_addr (map_addr),
      .i_map_wdata(map_wdata),
      .o_map_ack  (map_ack),
      .o_map_rdata(map_rdata)
  );

  // MODEL
  logic [MAP_ENTRY_W-1:0] table_r       [NUM_CHANNELS] [ENTRIES];
  int                     prev_quadrant [NUM_CHANNELS];
  int                     expected_chan [           $];
  int                     expected_nbits[           $];
  int                     expected_bits [           $];
  bit                     hit_1024      [     ENTRIES];
  int                     errors = 0;
  int                     checked = 0;

  function automatic int order_bits(qam_e order);
    case (order)
      QAM16:   return 4;
      QAM32:   return 5;
      QAM64:   return 6;
      QAM128:  return 7;
      QAM256:  return 8;
      default: return 10;
    endcase
  endfunction

  function automatic int order_max(qam_e order);
    case (order)
      QAM16:   return 3;
      QAM32:   return 5;
      QAM64:   return 7;
      QAM128:  return 11;
      QAM256:  return 15;
      default: return 31;
    endcase
  endfunction

  // The slicer never sends the missing corners of the cross orders
  function automatic bit on_grid(qam_e order, int re, int im);
    int x = (re < 0) ? -re : re;
    int y = (im < 0) ? -im : im;
    if (order == QAM32) return !(x == 5 && y == 5);
    if (order == QAM128) return !(x >= 9 && y >= 9);
    return 1'b1;
  endfunction

  function automatic int table_index(int a, int b);
    return 64 * (2 * (b >> 3) + (a >> 3)) + 8 * (b & 7) + (a & 7);
  endfunction

  // Decoding rule of the demapper note
  function automatic int symbol_of(int chan, qam_e order, int re, int im);
    int quadrant, x, y, rotation, msbs, low, m, index;
    if (re > 0 && im > 0) begin
      quadrant = 0;
      x = re;
      y = im;
    end else if (re < 0 && im > 0) begin
      quadrant = 1;
      x = im;
      y = -re;
    end else if (re < 0 && im < 0) begin
      quadrant = 2;
      x = -re;
      y = -im;
    end else begin
      quadrant = 3;
      x = -im;
      y = re;
    end
    index = table_index((x - 1) / 2, (y - 1) / 2);
    if (order == QAM1024) hit_1024[index] = 1'b1;
    rotation = (quadrant - prev_quadrant[chan]) & 3;
    prev_quadrant[chan] = quadrant;
    case (rotation)
      0: msbs = 0;
      1: msbs = 2;
      2: msbs = 3;
      default: msbs = 1;
    endcase
    m   = order_bits(order);
    low = int'(table_r[chan][index]) & ((1 << (m - 2)) - 1);
    return (msbs << (m - 2)) | low;
  endfunction

  // TABLE PORT
  task automatic map_access(bit write, int chan, int index, logic [7:0] value,
                            output logic [7:0] data);
    map_req   <= 1'b1;
    map_we    <= write;
    map_addr  <= map_addr_t'((chan << MAP_INDEX_W) | index);
    map_wdata <= value;
    do @(posedge clk); while (!map_ack);
    data = map_rdata;
    map_req <= 1'b0;
    @(posedge clk);
  endtask

  // DECISIONS
  task automatic send(int chan, qam_e order);
    int limit = order_max(order);
    int re, im;
    do begin
      re = 2 * $urandom_range(0, limit) - limit;
      im = 2 * $urandom_range(0, limit) - limit;
    end while (!on_grid(
        order, re, im
    ));
    mode[chan].order <= order;
    dec_valid <= 1'b1;
    dec <= '0;
    dec.chan <= chan_t'(chan);
    dec.re <= re[$bits(dec.re)-1:0];
    dec.im <= im[$bits(dec.im)-1:0];
    expected_chan.push_back(chan);
    expected_nbits.push_back(order_bits(order));
    expected_bits.push_back(symbol_of(chan, order, re, im));
    @(posedge clk);
    dec_valid <= 1'b0;
    repeat (DEC_SPACING - 1) @(posedge clk);
  endtask

  // OUTPUT CHECK
  always @(posedge clk) begin
    int chan, nbits, bits;
    if (rst_n && sym_valid) begin
      if (expected_chan.size() == 0) begin
        $error("symbol with none expected");
        errors++;
      end else begin
        chan  = expected_chan.pop_front();
        nbits = expected_nbits.pop_front();
        bits  = expected_bits.pop_front();
        checked++;
        if (int'(sym.chan) != chan || int'(sym.nbits) != nbits || int'(sym.bits) != bits) begin
          if (errors < 10) begin
            $error("channel %0d: symbol %0d bits 0x%0h, expected channel %0d, %0d bits 0x%0h",
                   sym.chan, sym.nbits, sym.bits, chan, nbits, bits);
          end
          errors++;
        end
      end
    end
  end

  // SEQUENCE
  initial begin
    int seed;
    logic [7:0] data;
    qam_e lower[5] = '{QAM16, QAM32, QAM64, QAM128, QAM256};
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    restart = '0;
    mode = '0;
    dec_valid = 1'b0;
    dec = '0;
    map_req = 1'b0;
    map_we = 1'b0;
    map_addr = '0;
    map_wdata = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) prev_quadrant[c] = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Random tables, read back
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int i = 0; i < ENTRIES; i++) begin
        table_r[c][i] = 8'($urandom);
        map_access(1'b1, c, i, table_r[c][i], data);
      end
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int i = 0; i < ENTRIES; i++) begin
        map_access(1'b0, c, i, '0, data);
        if (data !== table_r[c][i]) begin
          $error("channel %0d entry %0d reads 0x%0h, written 0x%0h", c, i, data, table_r[c][i]);
          errors++;
        end
      end
    end

    // 1024-QAM on channel 0 beside each lower order on channel 1
    foreach (lower[k]) begin
      for (int n = 0; n < DECISIONS_PER_ORDER; n++) begin
        send(0, QAM1024);
        send(1, lower[k]);
      end
    end
    repeat (10) @(posedge clk);

    for (int i = 0; i < ENTRIES; i++) begin
      if (!hit_1024[i]) begin
        $error("1024-QAM entry %0d never read", i);
        errors++;
      end
    end
    if (expected_chan.size() != 0) begin
      $error("%0d symbols missing", expected_chan.size());
      errors++;
    end
    $display("%0d symbols checked", checked);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
