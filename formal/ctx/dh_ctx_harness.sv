// Context store at two channels behind an abstract stage with free writes.
module dh_ctx_harness
  import dh_pkg::*;
#(
    parameter int NUM_CHANNELS = 2,
    parameter int CTX_W = 5,
    parameter int WORD_W = 2,
    parameter int DRAIN_CYCLES = 4,
    parameter logic [CTX_W-1:0] RESET_CTX = 5'b10110
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_go,  // first swap after reset
    input logic [NUM_CHANNELS-1:0] i_restart,
    input logic i_work_we,
    input logic [CTX_W-1:0] i_work_d,
    input logic i_retired_we,
    input logic [CTX_W-1:0] i_retired_d
);

  localparam int PHASE_W = $clog2(SLOT_CYCLES + 1);

  // SLOT TIMING
  // Swaps come exactly one slot apart, the first into channel 0 at a free time.
  logic started_r;
  logic [PHASE_W-1:0] phase_r;
  chan_t next_chan_r;
  logic swap;

  assign swap = i_rst_n && (started_r ? (phase_r == PHASE_W'(SLOT_CYCLES)) : i_go);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b0;
      phase_r <= '0;
      next_chan_r <= '0;
    end else begin
      if (swap) begin
        started_r <= 1'b1;
        phase_r <= PHASE_W'(1);
        next_chan_r <= chan_t'((int'(next_chan_r) + 1) % NUM_CHANNELS);
      end else if (started_r) begin
        phase_r <= phase_r + PHASE_W'(1);
      end
    end
  end

  // DESIGN UNDER PROOF
  chan_t work_chan;
  logic [CTX_W-1:0] work;
  chan_t retired_chan;
  logic retired_open;
  logic [CTX_W-1:0] retired;
  logic retired_we;

  // The stage writes the retired set only inside the drain window
  assign retired_we = i_retired_we && retired_open;

  dh_ctx #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .CTX_W       (CTX_W),
      .WORD_W      (WORD_W),
      .DRAIN_CYCLES(DRAIN_CYCLES),
      .RESET_CTX   (RESET_CTX)
  ) u_ctx (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_swap        (swap),
      .i_swap_chan   (next_chan_r),
      .i_restart     (i_restart),
      .o_work_chan   (work_chan),
      .o_work        (work),
      .i_work_we     (i_work_we),
      .i_work_d      (i_work_d),
      .o_retired_chan(retired_chan),
      .o_retired_open(retired_open),
      .o_retired     (retired),
      .i_retired_we  (retired_we),
      .i_retired_d   (i_retired_d)
  );

  dh_ctx_props #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .CTX_W       (CTX_W),
      .WORD_W      (WORD_W),
      .DRAIN_CYCLES(DRAIN_CYCLES),
      .RESET_CTX   (RESET_CTX)
  ) u_props (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_swap        (swap),
      .i_swap_chan   (next_chan_r),
      .i_restart     (i_restart),
      .o_work_chan   (work_chan),
      .o_work        (work),
      .i_work_we     (i_work_we),
      .i_work_d      (i_work_d),
      .o_retired_chan(retired_chan),
      .o_retired_open(retired_open),
      .o_retired     (retired),
      .i_retired_we  (retired_we),
      .i_retired_d   (i_retired_d)
  );

  // START IN RESET
`ifdef FORMAL
  logic past_valid_r = 1'b0;

  always_ff @(posedge i_clk) past_valid_r <= 1'b1;

  always_comb begin
    if (!past_valid_r) assume (!i_rst_n);
  end
`endif

endmodule
