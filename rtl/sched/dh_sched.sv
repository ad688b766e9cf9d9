// Input FIFOs, slot table and beat generator of the shared datapath.
module dh_sched
  import dh_pkg::*;
#(
    parameter int NUM_CHANNELS = 8,
    localparam int CH_W = $clog2(NUM_CHANNELS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // SAMPLE INPUT
    input  logic            i_s_tvalid,
    output logic            o_s_tready,
    // Only bits 27:16 (Q) and 11:0 (I) carry the sample
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [    31:0] i_s_tdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [CH_W-1:0] i_s_tdest,

    // CHANNEL CONTROL
    input logic [NUM_CHANNELS-1:0] i_enable,
    input logic [NUM_CHANNELS-1:0] i_restart,

    // TOKENS
    output logic                      o_tok_valid,
    output tok_t                      o_tok,
    output epoch_t [NUM_CHANNELS-1:0] o_epoch,

    // EVENTS
    output logic  o_drop_valid,
    output chan_t o_drop_chan,
    output logic  o_fifo_err_valid,
    output chan_t o_fifo_err_chan
);

  localparam int PTR_W = $clog2(FIFO_DEPTH) + 1;  // with the wrap bit
  localparam int PAIRS = FIFO_DEPTH / 2;
  localparam int PAIR_W = $clog2(PAIRS);
  localparam int PACK_W = 2 * IN_W;  // Q above I
  localparam int WORD_W = 2 * PACK_W;  // two samples, the older one in the low half
  localparam int RAM_DEPTH = NUM_CHANNELS * PAIRS;
  localparam int RAM_AW = CH_W + PAIR_W;
  localparam string RAM_MACRO = (RAM_DEPTH * WORD_W > 4096) ? "fakeregfile_128x64" : "auto";

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [CH_W-1:0] idx_t;

  // CHANNEL STATE
  ptr_t      [NUM_CHANNELS-1:0] wptr_r;
  ptr_t      [NUM_CHANNELS-1:0] wptr_nxt;
  ptr_t      [NUM_CHANNELS-1:0] rptr_r;
  ptr_t      [NUM_CHANNELS-1:0] rptr_nxt;
  logic      [NUM_CHANNELS-1:0] running_r;  // popping since a slot start at the watermark
  logic      [NUM_CHANNELS-1:0] running_nxt;
  logic      [NUM_CHANNELS-1:0] overflow_r;  // re-centre at the next slot start
  logic      [NUM_CHANNELS-1:0] overflow_nxt;
  epoch_t    [NUM_CHANNELS-1:0] epoch_r;
  epoch_t    [NUM_CHANNELS-1:0] epoch_nxt;
  logic      [NUM_CHANNELS-1:0] enable_r;
  logic      [NUM_CHANNELS-1:0] restart_r;
  logic      [NUM_CHANNELS-1:0] flush;

  // INPUT STAGE
  logic                         ready_r;
  logic                         in_valid_r;
  idx_t                         in_chan_r;
  logic      [      PACK_W-1:0] in_sample_r;
  ptr_t                         in_level;
  logic                         in_full;
  logic                         push;
  logic                         drop;
  logic                         over_push;
  logic                         over_report;

  // BEAT COUNTERS
  logic      [             1:0] phase_r;
  logic      [      BEAT_W-1:0] beat_r;
  idx_t                         slot_r;
  logic                         decide;
  logic                         slot_start;
  logic                         slot_pop_r;
  logic                         slot_pop_nxt;

  // POP DECISION
  ptr_t                         slot_level;
  ptr_t                         recentre_ptr;
  ptr_t                         pop_ptr;
  logic                         pop;
  logic                         recentre;
  logic                         start;
  logic                         under_event;
  logic                         run_decision;

  // FIFO RAM
  logic                         ram_we;
  logic      [      RAM_AW-1:0] ram_waddr;
  logic      [      WORD_W-1:0] ram_wdata;
  logic      [      WORD_W-1:0] ram_wmask;
  logic                         ram_re;
  logic      [      RAM_AW-1:0] ram_raddr;
  logic      [      WORD_W-1:0] ram_rdata;

  // TOKEN PIPELINE
  logic                         dec_valid_r;
  beat_hdr_t                    dec_hdr_r;
  logic                         dec_pop_r;
  logic                         dec_from_ram_r;
  logic      [      PACK_W-1:0] hold_r;  // later sample of the last pair read
  logic      [      PACK_W-1:0] pop_sample;
  logic                         tok_valid_r;
  tok_t                         tok_r;
  tok_t                         tok_nxt;

  // EVENT OUTPUTS
  logic                         drop_valid_r;
  chan_t                        drop_chan_r;
  logic                         err_valid_r;
  logic                         err_valid_nxt;
  chan_t                        err_chan_r;
  chan_t                        err_chan_nxt;
  logic                         under_pend_r;  // underflow waiting behind an overflow report
  logic                         under_pend_nxt;

  // Ready from the second cycle after reset on, and low at once when a reset
  // starts. The input drops what it cannot queue, so it never stalls otherwise.
  assign o_s_tready = ready_r && i_rst_n;

  // FLUSH
  // A restart or a low enable flushes the FIFO one cycle later, together with
  // the beat accepted in the cycle of the restart.
  assign flush = restart_r | ~enable_r;

  // PUSH
  always_comb begin
    in_level = wptr_r[in_chan_r] - rptr_r[in_chan_r];
    in_full = in_level[PTR_W-1];
    push = in_valid_r && !flush[in_chan_r] && !in_full;
    drop = in_valid_r && (flush[in_chan_r] || in_full);
    over_push = in_valid_r && !flush[in_chan_r] && in_full;
    over_report = over_push && !overflow_r[in_chan_r];

    ram_we = push;
    ram_waddr = {in_chan_r, wptr_r[in_chan_r][PAIR_W:1]};
    ram_wdata = {in_sample_r, in_sample_r};
    ram_wmask = wptr_r[in_chan_r][0] ? {{PACK_W{1'b1}}, {PACK_W{1'b0}}}
                                      : {{PACK_W{1'b0}}, {PACK_W{1'b1}}};
  end

  // POP
  // Pops of a slot start at an even pointer and come in pairs, so one RAM read
  // serves two beats and never meets a write to the same word.
  always_comb begin
    decide = (phase_r == 2'd0);
    slot_start = decide && (beat_r == '0);
    slot_level = wptr_r[slot_r] - rptr_r[slot_r];
    recentre_ptr = {wptr_r[slot_r][PTR_W-1:1] - (PTR_W - 1)'(FIFO_WATERMARK / 2), 1'b0};

    recentre = 1'b0;
    start = 1'b0;
    under_event = 1'b0;
    run_decision = running_r[slot_r];
    if (slot_start && !flush[slot_r]) begin
      if (overflow_r[slot_r]) begin
        recentre = 1'b1;
        run_decision = 1'b1;
      end else if (running_r[slot_r]) begin
        under_event  = (slot_level < ptr_t'(SLOT_BEATS));
        run_decision = !under_event;
      end else begin
        start = (slot_level >= ptr_t'(FIFO_WATERMARK));
        run_decision = start;
      end
    end

    if (flush[slot_r]) begin
      slot_pop_nxt = 1'b0;
    end else if (slot_start) begin
      slot_pop_nxt = run_decision;
    end else begin
      slot_pop_nxt = slot_pop_r;
    end

    pop = decide && slot_pop_nxt;
    pop_ptr = recentre ? recentre_ptr : rptr_r[slot_r];
    ram_re = pop && !pop_ptr[0];
    ram_raddr = {slot_r, pop_ptr[PAIR_W:1]};
  end

  // POINTERS AND CHANNEL FLAGS
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      wptr_nxt[c] = wptr_r[c];
      rptr_nxt[c] = rptr_r[c];
      running_nxt[c] = running_r[c];
      overflow_nxt[c] = overflow_r[c];

      if (push && (in_chan_r == idx_t'(c))) begin
        wptr_nxt[c] = wptr_r[c] + 1'b1;
      end
      if (pop && (slot_r == idx_t'(c))) begin
        rptr_nxt[c] = pop_ptr + 1'b1;
      end
      if (slot_start && (slot_r == idx_t'(c))) begin
        running_nxt[c] = run_decision;
      end
      if (over_push && (in_chan_r == idx_t'(c))) begin
        overflow_nxt[c] = 1'b1;
      end
      if (recentre && (slot_r == idx_t'(c))) begin
        overflow_nxt[c] = 1'b0;
      end

      if (flush[c]) begin
        wptr_nxt[c] = '0;
        rptr_nxt[c] = '0;
        running_nxt[c] = 1'b0;
        overflow_nxt[c] = 1'b0;
      end

      epoch_nxt[c] = epoch_r[c] + epoch_t'(i_restart[c] || (enable_r[c] && !i_enable[c]));
    end
  end

  // FIFO RAM
  dh_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(WORD_W),
      .MACRO(RAM_MACRO)
  ) u_fifo_ram (
      .i_clk  (i_clk),
      .i_we   (ram_we),
      .i_waddr(ram_waddr),
      .i_wdata(ram_wdata),
      .i_wmask(ram_wmask),
      .i_re   (ram_re),
      .i_raddr(ram_raddr),
      .o_rdata(ram_rdata)
  );

  // TOKEN
  always_comb begin
    pop_sample = dec_from_ram_r ? ram_rdata[PACK_W-1:0] : hold_r;

    tok_nxt = '0;
    tok_nxt.hdr = dec_hdr_r;
    tok_nxt.data_valid = dec_pop_r;
    if (dec_pop_r) begin
      tok_nxt.data.re = SAMPLE_W'(signed'(pop_sample[IN_W-1:0]));
      tok_nxt.data.im = SAMPLE_W'(signed'(pop_sample[PACK_W-1:IN_W]));
    end
  end

  // ERROR REPORTS
  // An overflow report goes out at once and an underflow found in the same
  // cycle waits in under_pend_r. Within one slot every other channel reports
  // at most one overflow, so the underflow still belongs to the slot's channel
  // when it goes out.
  always_comb begin
    err_valid_nxt  = over_report || under_pend_r || under_event;
    err_chan_nxt   = over_report ? chan_t'(in_chan_r) : chan_t'(slot_r);
    under_pend_nxt = over_report && (under_pend_r || under_event);
  end

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wptr_r <= '0;
      rptr_r <= '0;
      running_r <= '0;
      overflow_r <= '0;
      epoch_r <= '0;
      enable_r <= '0;
      restart_r <= '0;
      ready_r <= 1'b0;
      in_valid_r <= 1'b0;
      phase_r <= '0;
      beat_r <= '0;
      slot_r <= '0;
      slot_pop_r <= 1'b0;
      dec_valid_r <= 1'b0;
      dec_pop_r <= 1'b0;
      dec_from_ram_r <= 1'b0;
      tok_valid_r <= 1'b0;
      drop_valid_r <= 1'b0;
      err_valid_r <= 1'b0;
      under_pend_r <= 1'b0;
    end else begin
      wptr_r <= wptr_nxt;
      rptr_r <= rptr_nxt;
      running_r <= running_nxt;
      overflow_r <= overflow_nxt;
      epoch_r <= epoch_nxt;
      enable_r <= i_enable;
      restart_r <= i_restart;
      ready_r <= 1'b1;
      in_valid_r <= i_s_tvalid && ready_r;

      phase_r <= (phase_r == 2'(BEAT_CYCLES - 1)) ? 2'd0 : phase_r + 2'd1;
      if (phase_r == 2'(BEAT_CYCLES - 1)) begin
        beat_r <= beat_r + 1'b1;
        if (beat_r == BEAT_W'(SLOT_BEATS - 1)) begin
          slot_r <= slot_r + 1'b1;
        end
      end
      slot_pop_r <= slot_pop_nxt;

      dec_valid_r <= decide;
      dec_pop_r <= pop;
      dec_from_ram_r <= ram_re;
      tok_valid_r <= dec_valid_r;
      drop_valid_r <= drop;
      err_valid_r <= err_valid_nxt;
      under_pend_r <= under_pend_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    in_chan_r   <= i_s_tdest;
    in_sample_r <= {i_s_tdata[16+:IN_W], i_s_tdata[0+:IN_W]};
    if (decide) begin
      dec_hdr_r.chan  <= chan_t'(slot_r);
      dec_hdr_r.epoch <= epoch_r[slot_r];
      dec_hdr_r.beat  <= beat_r;
      dec_hdr_r.first <= (beat_r == '0);
      dec_hdr_r.last  <= (beat_r == BEAT_W'(SLOT_BEATS - 1));
    end
    if (dec_from_ram_r) begin
      hold_r <= ram_rdata[WORD_W-1:PACK_W];
    end
    tok_r <= tok_nxt;
    drop_chan_r <= chan_t'(in_chan_r);
    err_chan_r <= err_chan_nxt;
  end

  assign o_tok_valid = tok_valid_r;
  assign o_tok = tok_r;
  assign o_epoch = epoch_r;
  assign o_drop_valid = drop_valid_r;
  assign o_drop_chan = drop_chan_r;
  assign o_fifo_err_valid = err_valid_r;
  assign o_fifo_err_chan = err_chan_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_ready_at_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_s_tready)
  else $error("dh_sched: input ready during reset");

  a_ready_after_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_s_tready)
  else $error("dh_sched: input ready in the first cycle after reset");

  a_beat_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_s_tvalid && o_s_tready) |=> in_valid_r)
  else $error("dh_sched: accepted input beat lost");

  a_push_or_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_valid_r |-> (push != drop))
  else $error("dh_sched: input beat both pushed and dropped");

  a_push_not_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> (in_level < ptr_t'(FIFO_DEPTH)))
  else $error("dh_sched: push to a full FIFO");

  a_pop_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pop |-> ((wptr_r[slot_r] - pop_ptr) >= (pop_ptr[0] ? ptr_t'(1) : ptr_t'(2))))
  else $error("dh_sched: pop from channel %0d beyond its samples", slot_r);

  a_slot_start_even :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (slot_start && pop) |-> !pop_ptr[0])
  else $error("dh_sched: slot of channel %0d starts at an odd read pointer", slot_r);

  a_recentre_forward :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    recentre |-> (slot_level >= ptr_t'(FIFO_DEPTH - SLOT_BEATS)))
  else $error("dh_sched: re-centre of channel %0d at level %0d", slot_r, slot_level);

  a_no_read_write_clash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (ram_we && ram_re) |-> (ram_waddr != ram_raddr))
  else $error("dh_sched: FIFO word read and written in one cycle");

  a_underflow_in_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) under_pend_r |-> !slot_start)
  else $error("dh_sched: underflow report still waiting at the next slot start");

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_level_check
    a_level :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (wptr_r[c] - rptr_r[c]) <= ptr_t'(FIFO_DEPTH))
    else $error("dh_sched: FIFO %0d pointers apart by more than its depth", c);
  end

  a_tok_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_tok_valid |=> (!o_tok_valid) [* BEAT_CYCLES - 1] ##1 o_tok_valid)
  else $error("dh_sched: tokens not %0d cycles apart", BEAT_CYCLES);

  a_tok_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tok_valid |-> (o_tok.hdr.first == (o_tok.hdr.beat == '0))
      && (o_tok.hdr.last == (o_tok.hdr.beat == BEAT_W'(SLOT_BEATS - 1)))
      && (int'(o_tok.hdr.chan) < NUM_CHANNELS) && !o_tok.strobe)
  else $error("dh_sched: token flags do not match beat %0d", o_tok.hdr.beat);

  a_slot_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_rst_n && o_tok_valid && !o_tok.hdr.last) ##BEAT_CYCLES o_tok_valid
      |-> (o_tok.hdr.chan == $past(
      o_tok.hdr.chan, BEAT_CYCLES
  )) && (o_tok.hdr.beat == $past(
      o_tok.hdr.beat, BEAT_CYCLES
  ) + 1'b1))
  else $error("dh_sched: beat order broken in the slot of channel %0d", o_tok.hdr.chan);

  a_slot_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_rst_n && o_tok_valid && o_tok.hdr.last) ##BEAT_CYCLES o_tok_valid
      |-> (o_tok.hdr.chan == chan_t'((int'($past(
      o_tok.hdr.chan, BEAT_CYCLES
  )) + 1) % NUM_CHANNELS)) && o_tok.hdr.first)
  else $error("dh_sched: slot of channel %0d out of order", o_tok.hdr.chan);
`endif

endmodule
