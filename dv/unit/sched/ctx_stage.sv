// Dummy stage that keeps per-channel counters in a context store and checks it.
module ctx_stage #(
    parameter int NUM_CHANNELS = 8,
    parameter int CTX_W = 200,
    parameter int WORD_W = 48,
    parameter int DRAIN_CYCLES = 37,
    parameter int LATENCY = 5,  // cycle of the first swap after reset
    parameter string MACRO = "auto"
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [NUM_CHANNELS-1:0] restart,
    input bit                      writes_on
);
  import dh_pkg::*;

  localparam logic [CTX_W-1:0] RESET_CTX = CTX_W'({4{64'h3C5A_96E1_0F1E_2D4B}});

  // Context fields of the dummy stage
  localparam int TAG_LO = 0;  // 8'hA0 + channel
  localparam int WORK_LO = 8;  // 24-bit count of working-set writes
  localparam int DRAIN_LO = 32;  // 24-bit count of drain-window writes
  localparam int PAYLOAD_LO = 56;  // random filler up to CTX_W

  typedef logic [CTX_W-1:0] ctx_t;

  logic  swap;
  chan_t swap_chan;
  chan_t work_chan;
  ctx_t  work;
  logic  work_we = 1'b0;
  ctx_t  work_d;
  chan_t retired_chan;
  logic  retired_open;
  ctx_t  retired;
  logic  retired_we = 1'b0;
  ctx_t  retired_d;

  dh_ctx #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .CTX_W       (CTX_W),
      .WORD_W      (WORD_W),
      .DRAIN_CYCLES(DRAIN_CYCLES),
      .RESET_CTX   (RESET_CTX),
      .MACRO       (MACRO)
  ) u_ctx (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_swap        (swap),
      .i_swap_chan   (swap_chan),
      .i_restart     (restart),
      .o_work_chan   (work_chan),
      .o_work        (work),
      .i_work_we     (work_we),
      .i_work_d      (work_d),
      .o_retired_chan(retired_chan),
      .o_retired_open(retired_open),
      .o_retired     (retired),
      .i_retired_we  (retired_we),
      .i_retired_d   (retired_d)
  );

  // SLOT TIMING
  int cyc = 0;  // cycles since reset release
  bit swapped = 1'b0;  // a swap happened since reset
  bit retired_real = 1'b0;  // the retired set was a working set since reset
  int last_swap;

  assign swap = rst_n && (cyc >= LATENCY) && ((cyc - LATENCY) % SLOT_CYCLES == 0);
  assign swap_chan = chan_t'(((cyc - LATENCY) / SLOT_CYCLES) % NUM_CHANNELS);

  // MODEL
  ctx_t model[NUM_CHANNELS];
  bit pending[NUM_CHANNELS];  // a restart waits for the next swap into the channel
  int cur_chan;
  int errors = 0;
  int swaps = 0;
  int same_chan_slots = 0;  // write-back and prefetch of one channel in a slot
  int drain_writes = 0;
  int work_writes = 0;
  int fresh_swaps = 0;
  int restart_incoming_at_swap = 0;
  int restart_in_shadow = 0;
  int restart_working = 0;
  int restart_draining = 0;

  task automatic fail(string msg);
    errors++;
    $error("ctx %0d bits, drain %0d: %s (cycle %0d)", CTX_W, DRAIN_CYCLES, msg, cyc);
  endtask

  function automatic ctx_t update(ctx_t value, int chan, int field_lo);
    ctx_t next;
    next = value;
    next[TAG_LO+:8] = 8'hA0 + 8'(chan);
    next[field_lo+:24] = value[field_lo+:24] + 24'd1;
    for (int b = PAYLOAD_LO; b < CTX_W; b++) next[b] = 1'($urandom);
    return next;
  endfunction

  always @(posedge clk) begin
    int phase;
    int incoming;
    int outgoing;

    // checks of the cycle that ends here
    if (rst_n && swapped) begin
      phase = int'(cyc - last_swap);
      if (work_chan !== chan_t'(cur_chan)) fail($sformatf("working channel %0d", work_chan));
      else if (work !== model[cur_chan])
        fail($sformatf("working set of channel %0d differs", cur_chan));
      if (retired_open !== (phase >= 1 && phase <= DRAIN_CYCLES)) begin
        fail($sformatf("drain window %b at phase %0d", retired_open, phase));
      end
      if (retired_open && retired_real) begin
        if (retired_chan !== chan_t'((cur_chan + NUM_CHANNELS - 1) % NUM_CHANNELS)) begin
          fail($sformatf("retired channel %0d while channel %0d works", retired_chan, cur_chan));
        end else if (retired !== model[retired_chan]) begin
          fail($sformatf("retired set of channel %0d differs", retired_chan));
        end
      end
    end

    // restarts, classified by where the channel's context is at the time
    if (!rst_n) begin
      for (int c = 0; c < NUM_CHANNELS; c++) pending[c] = 1'b1;
    end else begin
      phase = swapped ? int'(cyc - last_swap) : -1;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (restart[c]) begin
          pending[c] = 1'b1;
          if (swap && c == int'(swap_chan)) restart_incoming_at_swap++;
          else if (swapped && c == (cur_chan + 1) % NUM_CHANNELS
                   && phase > DRAIN_CYCLES + (CTX_W + WORD_W - 1) / WORD_W)
            restart_in_shadow++;
          else if (swapped && c == cur_chan) restart_working++;
          if (swapped && retired_open && c == int'(retired_chan)) restart_draining++;
        end
      end
    end

    // writes of this cycle, then the swap
    if (rst_n) begin
      if (work_we) begin
        model[cur_chan] = work_d;
        work_writes++;
      end
      if (retired_we) begin
        model[retired_chan] = retired_d;
        drain_writes++;
      end
      if (swap) begin
        incoming = int'(swap_chan);
        outgoing = cur_chan;
        if (swapped && outgoing == (incoming + 1) % NUM_CHANNELS) same_chan_slots++;
        if (pending[incoming]) begin
          model[incoming]   = RESET_CTX;
          pending[incoming] = 1'b0;
          fresh_swaps++;
        end
        if (swapped && outgoing == incoming) fail("swap to the same channel");
        retired_real = swapped;
        cur_chan = incoming;
        last_swap = cyc;
        swapped = 1'b1;
        swaps++;
      end
    end

    if (!rst_n) begin
      swapped = 1'b0;
      retired_real = 1'b0;
    end
  end

  always @(posedge clk) begin
    cyc <= rst_n ? cyc + 1 : 0;
  end

  // Stage writes, driven after the edge from the sets of the coming cycle
  always @(negedge clk) begin
    work_we <= 1'b0;
    retired_we <= 1'b0;
    if (rst_n && writes_on && swapped) begin
      if ($urandom_range(2) == 0) begin
        work_we <= 1'b1;
        work_d  <= update(work, int'(work_chan), WORK_LO);
      end
      if (retired_open && ($urandom_range(1) == 0)) begin
        retired_we <= 1'b1;
        retired_d  <= update(retired, int'(retired_chan), DRAIN_LO);
      end
    end
  end

endmodule
