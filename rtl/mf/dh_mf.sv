// Folded 41-tap SRRC matched filter at T/2, shared by the channels.
module dh_mf
  import dh_pkg::*;
  import dh_mf_srrc_pkg::*;
#(
    parameter int NUM_CHANNELS = 8,
    localparam int CH_W = $clog2(NUM_CHANNELS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic  [NUM_CHANNELS-1:0] i_restart,
    input logic  [NUM_CHANNELS-1:0] i_enable,
    input mode_t [NUM_CHANNELS-1:0] i_mode,

    // TOKENS
    input  logic i_tok_valid,
    input  tok_t i_tok,
    output logic o_tok_valid,
    output tok_t o_tok,

    // COEFFICIENT TABLE PORT
    input  logic              i_coef_req,
    input  logic              i_coef_we,
    input  logic [CHAN_W+4:0] i_coef_addr,
    input  logic [      15:0] i_coef_wdata,
    output logic              o_coef_ack,
    output logic [      15:0] o_coef_rdata
);

  localparam int HISTORY = SRRC_TAPS - 1;  // past samples kept in the context
  localparam int CPLX_W = 2 * SAMPLE_W;
  localparam int CTX_W = HISTORY * CPLX_W;
  localparam int MULTS = SRRC_WORDS / BEAT_CYCLES;  // per rail, each used once per cycle
  localparam int PRE_W = SAMPLE_W + 1;
  localparam int PROD_W = PRE_W + COEF_W;
  localparam int ACC_W = PROD_W + 5;  // 21 products
  localparam int FRAC_BITS = COEF_W - 1;
  localparam int LATENCY = 10;
  localparam int COEF_AW = 5;  // word index within a channel's set
  localparam int PREFETCH_FIRST = 2;  // slot cycle of the first prefetch read
  localparam int PREFETCH_LAST = PREFETCH_FIRST + SRRC_WORDS - 1;
  localparam int SLOT_CYCLE_W = $clog2(SLOT_CYCLES + 1);

  typedef logic signed [COEF_W-1:0] coef_t;
  typedef logic signed [PRE_W-1:0] pre_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [PROD_W:0] sum1_t;
  typedef logic signed [PROD_W+1:0] sum2_t;

  typedef struct packed {
    beat_hdr_t hdr;
    logic      data_valid;
    logic      strobe;
    logic      hold;
  } meta_t;

  // INPUT STAGE
  logic in_valid_r;
  // The hold flag travels in the token delay below, not in this copy
  /* verilator lint_off UNUSEDSIGNAL */
  tok_t in_tok_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic phase1_r;
  logic phase2_r;
  logic swap;

  assign swap = i_tok_valid && i_tok.hdr.first;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
      phase1_r   <= 1'b0;
      phase2_r   <= 1'b0;
    end else begin
      in_valid_r <= i_tok_valid;
      phase1_r   <= in_valid_r;
      phase2_r   <= phase1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_tok_valid) begin
      in_tok_r <= i_tok;
    end
  end

  // DELAY LINE CONTEXT
  // Entry i of the working set holds x[n-1-i] while the new sample x[n] is in
  // the input stage, and x[n-i] once it is shifted in at phase 0.
  logic  [CTX_W-1:0] work;
  logic  [CTX_W-1:0] work_shifted;
  logic              work_we;
  chan_t             work_chan;
  chan_t             retired_chan;
  logic              retired_open;
  logic  [CTX_W-1:0] retired;

  assign work_shifted = {work[CTX_W-CPLX_W-1:0], in_tok_r.data};
  assign work_we = in_valid_r && in_tok_r.data_valid;

  dh_ctx #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .CTX_W       (CTX_W),
      .WORD_W      (256),
      .DRAIN_CYCLES(0),
      .RESET_CTX   ('0),
      .MACRO       ("fakeram7_64x256")
  ) u_ctx (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_swap        (swap),
      .i_swap_chan   (i_tok.hdr.chan),
      .i_restart     (i_restart),
      .o_work_chan   (work_chan),
      .o_work        (work),
      .i_work_we     (work_we),
      .i_work_d      (work_shifted),
      .o_retired_chan(retired_chan),
      .o_retired_open(retired_open),
      .o_retired     (retired),
      .i_retired_we  (1'b0),
      .i_retired_d   ('0)
  );

  function automatic cplx_t entry(logic [CTX_W-1:0] line, int index);
    return line[index*CPLX_W+:CPLX_W];
  endfunction

  // LOADED COEFFICIENT SETS
  // The loaded sets live apart from the context and are read whatever the
  // channel's fresh flag says, so a restart never erases them. During each
  // slot the next channel's set is read into the shadow registers.
  logic  [SLOT_CYCLE_W-1:0] slot_cycle_r;
  logic                     slot_started_r;
  chan_t                    slot_chan_r;
  chan_t                    next_chan;
  logic                     prefetch_read;
  logic                     prefetch_capture_r;
  logic  [     COEF_AW-1:0] prefetch_index;
  logic  [     COEF_AW-1:0] capture_index_r;
  coef_t [  SRRC_WORDS-1:0] coef_shadow_r;
  coef_t [  SRRC_WORDS-1:0] coef_loaded_r;

  logic                     coef_ce;
  logic                     coef_we;
  logic  [CH_W+COEF_AW-1:0] coef_addr;
  logic  [      COEF_W-1:0] coef_rdata;
  logic                     apb_issue;
  logic                     apb_busy_r;
  logic  [        CH_W-1:0] next_index;

  // The channel count is a power of two, so the index wraps by itself
  assign next_index = slot_chan_r[CH_W-1:0] + 1'b1;
  assign next_chan = chan_t'(next_index);
  assign prefetch_read = slot_started_r && (slot_cycle_r >= SLOT_CYCLE_W'(PREFETCH_FIRST)) &&
      (slot_cycle_r <= SLOT_CYCLE_W'(PREFETCH_LAST));
  assign prefetch_index = COEF_AW'(slot_cycle_r - SLOT_CYCLE_W'(PREFETCH_FIRST));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_cycle_r       <= '0;
      slot_started_r     <= 1'b0;
      slot_chan_r        <= '0;
      prefetch_capture_r <= 1'b0;
      apb_busy_r         <= 1'b0;
    end else begin
      if (swap) begin
        slot_cycle_r   <= SLOT_CYCLE_W'(1);
        slot_started_r <= 1'b1;
        slot_chan_r    <= i_tok.hdr.chan;
      end else if (slot_cycle_r < SLOT_CYCLE_W'(SLOT_CYCLES)) begin
        slot_cycle_r <= slot_cycle_r + SLOT_CYCLE_W'(1);
      end
      prefetch_capture_r <= prefetch_read;
      apb_busy_r         <= apb_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    capture_index_r <= prefetch_index;
    if (prefetch_capture_r) begin
      coef_shadow_r[capture_index_r] <= coef_rdata;
    end
    if (swap) begin
      coef_loaded_r <= coef_shadow_r;
    end
  end

  // APB uses the RAM outside the 21-cycle prefetch window.
  assign apb_issue = i_coef_req && !apb_busy_r && !prefetch_read;
  assign coef_ce = prefetch_read || apb_issue;
  assign coef_we = apb_issue && i_coef_we;
  assign coef_addr = prefetch_read ? {next_chan[CH_W-1:0], prefetch_index} :
      {i_coef_addr[CH_W+COEF_AW-1:COEF_AW], i_coef_addr[COEF_AW-1:0]};

  dh_ram_sp #(
      .DEPTH(NUM_CHANNELS << COEF_AW),
      .WIDTH(COEF_W),
      .MACRO("fakeram_512x8")
  ) u_coef (
      .i_clk  (i_clk),
      .i_ce   (coef_ce),
      .i_we   (coef_we),
      .i_addr (coef_addr),
      .i_wdata(i_coef_wdata),
      .o_rdata(coef_rdata)
  );

  assign o_coef_ack   = apb_busy_r;
  assign o_coef_rdata = coef_rdata;

  // PRE-ADD
  // Phase p of a beat folds taps k = MULTS * p + j with 40 - k. Phase 0 reads
  // the line before the shift, phases 1 and 2 the line after it.
  logic              use_loaded;
  cplx_t [MULTS-1:0] near;
  cplx_t [MULTS-1:0] far;
  coef_t [MULTS-1:0] coef_sel;
  pre_t  [MULTS-1:0] pre_re_r;
  pre_t  [MULTS-1:0] pre_im_r;
  coef_t [MULTS-1:0] coef_r;

  assign use_loaded = i_mode[in_tok_r.hdr.chan[CH_W-1:0]].rolloff_loaded;

  always_comb begin
    for (int j = 0; j < MULTS; j++) begin
      if (phase1_r) begin
        near[j]     = entry(work, MULTS + j);
        far[j]      = entry(work, HISTORY - MULTS - j);
        coef_sel[j] = use_loaded ? coef_loaded_r[MULTS+j] : SRRC_BUILTIN[MULTS+j];
      end else if (phase2_r) begin
        near[j]     = entry(work, 2 * MULTS + j);
        far[j]      = (j == MULTS - 1) ? '0 : entry(work, HISTORY - 2 * MULTS - j);
        coef_sel[j] = use_loaded ? coef_loaded_r[2*MULTS+j] : SRRC_BUILTIN[2*MULTS+j];
      end else begin
        near[j]     = (j == 0) ? in_tok_r.data : entry(work, j - 1);
        far[j]      = entry(work, HISTORY - 1 - j);
        coef_sel[j] = use_loaded ? coef_loaded_r[j] : SRRC_BUILTIN[j];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < MULTS; j++) begin
      pre_re_r[j] <= PRE_W'(near[j].re) + PRE_W'(far[j].re);
      pre_im_r[j] <= PRE_W'(near[j].im) + PRE_W'(far[j].im);
      coef_r[j]   <= coef_sel[j];
    end
  end

  // MULTIPLY
  prod_t [MULTS-1:0] prod_re_r;
  prod_t [MULTS-1:0] prod_im_r;

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < MULTS; j++) begin
      prod_re_r[j] <= pre_re_r[j] * coef_r[j];
      prod_im_r[j] <= pre_im_r[j] * coef_r[j];
    end
  end

  // ADDER TREE
  sum1_t [3:0] sum1_re_r;
  sum1_t [3:0] sum1_im_r;
  sum2_t [1:0] sum2_re_r;
  sum2_t [1:0] sum2_im_r;
  logic signed [PROD_W+2:0] sum3_re_r;
  logic signed [PROD_W+2:0] sum3_im_r;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < 3; i++) begin
      sum1_re_r[i] <= (PROD_W + 1)'(prod_re_r[2*i]) + (PROD_W + 1)'(prod_re_r[2*i+1]);
      sum1_im_r[i] <= (PROD_W + 1)'(prod_im_r[2*i]) + (PROD_W + 1)'(prod_im_r[2*i+1]);
    end
    sum1_re_r[3] <= (PROD_W + 1)'(prod_re_r[MULTS-1]);
    sum1_im_r[3] <= (PROD_W + 1)'(prod_im_r[MULTS-1]);
    for (int i = 0; i < 2; i++) begin
      sum2_re_r[i] <= (PROD_W + 2)'(sum1_re_r[2*i]) + (PROD_W + 2)'(sum1_re_r[2*i+1]);
      sum2_im_r[i] <= (PROD_W + 2)'(sum1_im_r[2*i]) + (PROD_W + 2)'(sum1_im_r[2*i+1]);
    end
    sum3_re_r <= (PROD_W + 3)'(sum2_re_r[0]) + (PROD_W + 3)'(sum2_re_r[1]);
    sum3_im_r <= (PROD_W + 3)'(sum2_im_r[0]) + (PROD_W + 3)'(sum2_im_r[1]);
  end

  // ACCUMULATE OVER THE THREE PHASES
  // The phase flags reach the tree output five cycles after the pre-add.
  logic [4:0] first_delay_r;
  logic [4:0] last_delay_r;
  logic signed [ACC_W-1:0] acc_re_r;
  logic signed [ACC_W-1:0] acc_im_r;
  logic acc_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_delay_r <= '0;
      last_delay_r  <= '0;
      acc_done_r    <= 1'b0;
    end else begin
      first_delay_r <= {first_delay_r[3:0], in_valid_r};
      last_delay_r  <= {last_delay_r[3:0], phase2_r};
      acc_done_r    <= last_delay_r[4];
    end
  end

  always_ff @(posedge i_clk) begin
    if (first_delay_r[4]) begin
      acc_re_r <= ACC_W'(sum3_re_r);
      acc_im_r <= ACC_W'(sum3_im_r);
    end else begin
      acc_re_r <= acc_re_r + ACC_W'(sum3_re_r);
      acc_im_r <= acc_im_r + ACC_W'(sum3_im_r);
    end
  end

  // ROUND AND SATURATE
  localparam int WHOLE_W = ACC_W - FRAC_BITS;
  localparam logic signed [WHOLE_W-1:0] WHOLE_MAX = WHOLE_W'(2 ** (SAMPLE_W - 1) - 1);
  localparam logic signed [WHOLE_W-1:0] WHOLE_MIN = -WHOLE_W'(2 ** (SAMPLE_W - 1));

  // The fraction bits of the rounded sum are dropped on purpose.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic signed [SAMPLE_W-1:0] round_sat(logic signed [ACC_W-1:0] acc);
    logic signed [  ACC_W-1:0] rounded;
    logic signed [WHOLE_W-1:0] whole;
    rounded = acc + ACC_W'(1 << (FRAC_BITS - 1));
    whole   = rounded[ACC_W-1:FRAC_BITS];
    if (whole > WHOLE_MAX) begin
      return {1'b0, {(SAMPLE_W - 1) {1'b1}}};
    end else if (whole < WHOLE_MIN) begin
      return {1'b1, {(SAMPLE_W - 1) {1'b0}}};
    end
    return whole[SAMPLE_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // TOKEN DELAY
  meta_t [LATENCY-2:0] meta_r;
  logic  [LATENCY-2:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r     <= '0;
      o_tok_valid <= 1'b0;
    end else begin
      valid_r     <= {valid_r[LATENCY-3:0], i_tok_valid};
      o_tok_valid <= valid_r[LATENCY-2];
    end
  end

  always_ff @(posedge i_clk) begin
    meta_r[0] <= '{
        hdr: i_tok.hdr,
        data_valid: i_tok.data_valid,
        strobe: i_tok.strobe,
        hold: i_tok.hold
    };
    for (int i = 1; i < LATENCY - 1; i++) begin
      meta_r[i] <= meta_r[i-1];
    end
    o_tok.hdr        <= meta_r[LATENCY-2].hdr;
    o_tok.data_valid <= meta_r[LATENCY-2].data_valid;
    o_tok.strobe     <= meta_r[LATENCY-2].strobe;
    o_tok.hold       <= meta_r[LATENCY-2].hold;
    if (acc_done_r && meta_r[LATENCY-2].data_valid) begin
      o_tok.data.re <= round_sat(acc_re_r);
      o_tok.data.im <= round_sat(acc_im_r);
    end else begin
      o_tok.data <= '0;
    end
  end

  // ASSERTIONS
  // The retired set is never written late, the strobe travels in the token
  // delay, and i_enable serves only the table-write check below. With fewer
  // than eight channels the top channel bits of i_coef_addr are spare.
  logic unused_signals;
  assign unused_signals = ^{
      retired_chan,
      retired_open,
      retired,
      i_enable,
      i_coef_addr,
      in_tok_r.strobe,
      next_chan
  };

`ifndef SYNTHESIS
  a_token_cadence :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_tok_valid |=> !i_tok_valid ##1 !i_tok_valid ##1 i_tok_valid);

  a_token_on_working_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_valid_r && in_tok_r.data_valid |-> in_tok_r.hdr.chan == work_chan);

  a_result_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[LATENCY-2] |-> acc_done_r);

  a_prefetch_done_before_swap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      swap && slot_started_r |-> slot_cycle_r > SLOT_CYCLE_W'(PREFETCH_LAST + 1));

  a_coef_write_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_coef_req && i_coef_we |-> !i_enable[i_coef_addr[CH_W+COEF_AW-1:COEF_AW]]);

  a_coef_index_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_coef_req |-> i_coef_addr[COEF_AW-1:0] < COEF_AW'(SRRC_WORDS));

  a_coef_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_coef_req && !apb_busy_r |-> ##[1:SRRC_WORDS+1] o_coef_ack);
`endif

endmodule
