// Per-stage context store with a working set and a set that serves as retired set, then shadow set.
module dh_ctx
  import dh_pkg::*;
#(
    parameter int NUM_CHANNELS = 8,
    parameter int CTX_W = 64,  // context bits of one channel
    parameter int WORD_W = 64,  // context RAM word
    parameter int DRAIN_CYCLES = 0,  // cycles after the swap in which the retired set stays writable
    parameter logic [CTX_W-1:0] RESET_CTX = '0,
    parameter string MACRO = "auto"  // context RAM macro tile
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_swap,  // one-cycle pulse at the slot's first beat at this stage
    input chan_t i_swap_chan,  // channel of the slot that starts
    input logic [NUM_CHANNELS-1:0] i_restart,  // that channel's next prefetch gives RESET_CTX
    output chan_t o_work_chan,
    output logic [CTX_W-1:0] o_work,  // working set, from the cycle after i_swap
    input logic i_work_we,
    input logic [CTX_W-1:0] i_work_d,
    output chan_t o_retired_chan,
    output logic o_retired_open,  // the DRAIN_CYCLES cycles after the swap
    output logic [CTX_W-1:0] o_retired,
    input logic i_retired_we,
    input logic [CTX_W-1:0] i_retired_d
);

  localparam int CH_W = $clog2(NUM_CHANNELS);
  localparam int WORDS = (CTX_W + WORD_W - 1) / WORD_W;
  localparam int DEPTH = NUM_CHANNELS * WORDS;
  localparam int AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int WORD_IW = (WORDS > 1) ? $clog2(WORDS) : 1;
  localparam int PAD_W = (2 ** WORD_IW) * WORD_W;  // every value of the word index selects bits

  // Phases count cycles from the swap cycle (phase 0)
  localparam int WB_FIRST = DRAIN_CYCLES + 1;
  localparam int RD_FIRST = WB_FIRST + WORDS;
  localparam int CAP_FIRST = RD_FIRST + 1;
  localparam int CAP_LAST = RD_FIRST + WORDS;  // may be the next swap cycle
  localparam int IDLE = CAP_LAST + 1;
  localparam int PHASE_W = $clog2(SLOT_CYCLES + 2);

  // BUDGET CHECK
  if (CAP_LAST > SLOT_CYCLES) begin : g_budget_check
    $error(
        "dh_ctx: drain %0d + 2 x %0d words + 1 exceeds the %0d-cycle slot",
        DRAIN_CYCLES,
        WORDS,
        SLOT_CYCLES
    );
  end

  // The channel count is a power of two, so the index wraps by itself
  function automatic chan_t next_chan(chan_t chan);
    logic [CH_W-1:0] index;
    index = chan[CH_W-1:0] + 1'b1;
    return chan_t'(index);
  endfunction

  function automatic logic [AW-1:0] word_addr(logic [CH_W-1:0] chan, logic [WORD_IW-1:0] word);
    return AW'(AW'(chan) * AW'(WORDS) + AW'(word));
  endfunction

  // REGISTER SETS
  // The retired set is written back before the first prefetched word is
  // captured, so one register set holds the retired context and then the
  // shadow context of the same slot.
  logic [CTX_W-1:0] work_r;
  logic [CTX_W-1:0] work_nxt;
  logic [CTX_W-1:0] spare_r;
  logic [CTX_W-1:0] spare_nxt;
  logic [CTX_W-1:0] captured;
  logic [CTX_W-1:0] outgoing;
  logic [CTX_W-1:0] incoming;

  // CONTROL STATE
  logic [PHASE_W-1:0] phase_r;
  logic [PHASE_W-1:0] phase_nxt;
  logic open_r;  // drain window, registered for the stage's write enables
  logic open_nxt;
  chan_t work_chan_r;
  chan_t retired_chan_r;
  chan_t shadow_chan_r;
  logic shadow_held_r;  // shadow set belongs to shadow_chan_r until the swap
  logic shadow_held_nxt;
  logic shadow_fresh_r;  // swap delivers RESET_CTX
  logic shadow_fresh_nxt;
  logic [NUM_CHANNELS-1:0] fresh_r;
  logic [NUM_CHANNELS-1:0] fresh_nxt;

  // RAM PORT
  logic ram_ce;
  logic ram_we;
  logic [AW-1:0] ram_addr;
  logic [AW-1:0] wb_addr;
  logic [AW-1:0] rd_addr;
  logic [WORD_W-1:0] ram_wdata;
  logic [WORD_W-1:0] ram_rdata;

  logic wb_active;
  logic rd_active;
  logic cap_active;
  logic prefetch_start;
  logic incoming_fresh;
  chan_t prefetch_chan;
  logic [WORD_IW-1:0] wb_word;
  logic [WORD_IW-1:0] rd_word;
  logic [WORD_IW-1:0] cap_word;
  logic [PAD_W-1:0] retired_pad;

  // PHASE DECODE
  always_comb begin
    wb_active = (phase_r >= PHASE_W'(WB_FIRST)) && (phase_r < PHASE_W'(RD_FIRST));
    rd_active = (phase_r >= PHASE_W'(RD_FIRST)) && (phase_r < PHASE_W'(CAP_LAST));
    cap_active = (phase_r >= PHASE_W'(CAP_FIRST)) && (phase_r <= PHASE_W'(CAP_LAST));
    prefetch_start = (phase_r == PHASE_W'(RD_FIRST));
    wb_word = WORD_IW'(phase_r - PHASE_W'(WB_FIRST));
    rd_word = WORD_IW'(phase_r - PHASE_W'(RD_FIRST));
    cap_word = WORD_IW'(phase_r - PHASE_W'(CAP_FIRST));

    if (i_swap) begin
      phase_nxt = PHASE_W'(1);
    end else if (phase_r < PHASE_W'(IDLE)) begin
      phase_nxt = phase_r + PHASE_W'(1);
    end else begin
      phase_nxt = phase_r;
    end

    open_nxt = (phase_nxt >= PHASE_W'(1)) && (phase_nxt <= PHASE_W'(DRAIN_CYCLES));
  end

  assign prefetch_chan = next_chan(work_chan_r);

  // WRITE-BACK AND PREFETCH
  assign retired_pad = PAD_W'(spare_r);
  assign ram_ce = wb_active || rd_active;
  assign ram_we = wb_active;
  assign wb_addr = word_addr(retired_chan_r[CH_W-1:0], wb_word);
  assign rd_addr = word_addr(prefetch_chan[CH_W-1:0], rd_word);
  assign ram_addr = wb_active ? wb_addr : rd_addr;
  assign ram_wdata = retired_pad[wb_word*WORD_W+:WORD_W];

  dh_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WORD_W),
      .MACRO(MACRO)
  ) u_ram (
      .i_clk  (i_clk),
      .i_ce   (ram_ce),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  // The last word is captured in the next swap cycle when the budget is tight,
  // so the swap takes the shadow set with that word in place.
  for (genvar k = 0; k < WORDS; k++) begin : g_capture
    localparam int LO = k * WORD_W;
    localparam int SPAN = (CTX_W - LO < WORD_W) ? CTX_W - LO : WORD_W;
    assign captured[LO+:SPAN] = (cap_active && (cap_word == WORD_IW'(k))) ? ram_rdata[SPAN-1:0]
                                                                         : spare_r[LO+:SPAN];
  end

  // SWAP
  always_comb begin
    incoming_fresh = shadow_fresh_r || i_restart[shadow_chan_r[CH_W-1:0]];
    incoming = incoming_fresh ? RESET_CTX : captured;
    outgoing = i_work_we ? i_work_d : work_r;

    if (i_swap) begin
      work_nxt  = incoming;
      spare_nxt = outgoing;
    end else if (i_retired_we) begin
      work_nxt  = outgoing;
      spare_nxt = i_retired_d;
    end else begin
      work_nxt  = outgoing;
      spare_nxt = captured;
    end
  end

  // FRESH FLAGS
  // A restart of the channel whose context already sits in the shadow set marks
  // the shadow set alone, or the channel would be reset again a frame later.
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (prefetch_start && (prefetch_chan == chan_t'(c))) begin
        fresh_nxt[c] = 1'b0;
      end else if (shadow_held_r && (shadow_chan_r == chan_t'(c))) begin
        fresh_nxt[c] = fresh_r[c];
      end else begin
        fresh_nxt[c] = fresh_r[c] || i_restart[c];
      end
    end

    if (prefetch_start) begin
      shadow_fresh_nxt = fresh_r[prefetch_chan[CH_W-1:0]] || i_restart[prefetch_chan[CH_W-1:0]];
    end else begin
      shadow_fresh_nxt = shadow_fresh_r || (shadow_held_r && i_restart[shadow_chan_r[CH_W-1:0]]);
    end

    if (i_swap) begin
      shadow_held_nxt = 1'b0;
    end else if (prefetch_start) begin
      shadow_held_nxt = 1'b1;
    end else begin
      shadow_held_nxt = shadow_held_r;
    end
  end

  // REGISTERS
  // Reset leaves the store as if the slot of the last channel had just ended,
  // with channel 0 waiting fresh in the shadow set.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= PHASE_W'(IDLE);
      open_r <= 1'b0;
      work_chan_r <= chan_t'(NUM_CHANNELS - 1);
      retired_chan_r <= '0;
      shadow_chan_r <= '0;
      shadow_held_r <= 1'b1;
      shadow_fresh_r <= 1'b1;
      fresh_r <= {{(NUM_CHANNELS - 1) {1'b1}}, 1'b0};
    end else begin
      phase_r <= phase_nxt;
      open_r  <= open_nxt;
      if (i_swap) begin
        work_chan_r <= i_swap_chan;
        retired_chan_r <= work_chan_r;
      end
      if (prefetch_start) begin
        shadow_chan_r <= prefetch_chan;
      end
      shadow_held_r <= shadow_held_nxt;
      shadow_fresh_r <= shadow_fresh_nxt;
      fresh_r <= fresh_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    work_r  <= work_nxt;
    spare_r <= spare_nxt;
  end

  assign o_work_chan = work_chan_r;
  assign o_work = work_r;
  assign o_retired_chan = retired_chan_r;
  assign o_retired = spare_r;
  assign o_retired_open = open_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  function automatic logic in_range(logic [AW-1:0] addr, chan_t chan);
    return (int'(addr) / WORDS) == int'(chan);
  endfunction

  a_swap_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_swap |=> (!i_swap) [* SLOT_CYCLES - 1] ##1 i_swap)
  else $error("dh_ctx: swaps are not %0d cycles apart", SLOT_CYCLES);

  a_slot_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_swap |-> (i_swap_chan == next_chan(
      work_chan_r
  )) && shadow_held_r && (shadow_chan_r == i_swap_chan))
  else $error("dh_ctx: swap to channel %0d after channel %0d", i_swap_chan, work_chan_r);

  a_budget :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_swap |-> (phase_r >= PHASE_W'(CAP_LAST)))
  else $error("dh_ctx: swap before the prefetch completed");

  a_spare_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cap_active |-> !open_r && !wb_active)
  else $error("dh_ctx: prefetch capture while the retired set is still in use");

  a_drain_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_retired_we |-> o_retired_open)
  else $error("dh_ctx: retired set written outside the drain window");

  a_ram_writeback_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (ram_ce && ram_we) |-> in_range(
      ram_addr, retired_chan_r
  ))
  else $error("dh_ctx: write-back outside channel %0d", retired_chan_r);

  a_ram_prefetch_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (ram_ce && !ram_we) |-> in_range(
      ram_addr, prefetch_chan
  ))
  else $error("dh_ctx: prefetch outside channel %0d", prefetch_chan);

  a_chan_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_swap |-> (int'(i_swap_chan) < NUM_CHANNELS))
  else $error("dh_ctx: swap channel %0d out of range", i_swap_chan);
`endif

endmodule
