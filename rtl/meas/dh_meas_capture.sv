// Capture of 4,096 consecutive slicer inputs of one channel into one RAM macro.
module dh_meas_capture
  import dh_pkg::*;
#(
    parameter int NUM_CHANNELS = 8,
    localparam int CH_W = $clog2(NUM_CHANNELS),
    localparam int ENTRIES = 4096,
    localparam int INDEX_W = $clog2(ENTRIES),
    localparam int COUNT_W = INDEX_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // START
    input logic            i_start,
    input logic [CH_W-1:0] i_start_chan,
    input logic            i_start_wait_lock,

    // DECISIONS
    input logic                      i_dec_valid,
    // Only the slicer input is captured, not the decision
    /* verilator lint_off UNUSEDSIGNAL */
    input dec_t                      i_dec,
    /* verilator lint_on UNUSEDSIGNAL */
    input epoch_t [NUM_CHANNELS-1:0] i_epoch,
    input logic   [NUM_CHANNELS-1:0] i_eq_dd,

    // WINDOW READ
    input  logic               i_read_req,
    input  logic [INDEX_W-1:0] i_read_index,
    output logic               o_read_ack,
    output logic [       31:0] o_read_data,

    // PROGRESS
    output logic               o_busy,
    output logic               o_done,
    output logic               o_cut,
    output logic [COUNT_W-1:0] o_entries,
    output logic               o_end,
    output logic [   CH_W-1:0] o_end_chan
);

  localparam int SAMPLE_OUT_W = 9;
  localparam int DROP = 5;  // slicer-input LSBs dropped, so a level reads 16
  localparam int ENTRY_W = 2 * SAMPLE_OUT_W;
  localparam int WORD_W = 2 * ENTRY_W;
  localparam int WORDS = ENTRIES / 2;
  localparam int WORD_AW = INDEX_W - 1;

  typedef logic signed [SAMPLE_OUT_W-1:0] out_t;
  typedef logic signed [SAMPLE_W-DROP-1:0] shifted_t;

  localparam shifted_t OUT_MAX = shifted_t'(2 ** (SAMPLE_OUT_W - 1) - 1);
  localparam shifted_t OUT_MIN = shifted_t'(-(2 ** (SAMPLE_OUT_W - 1)));

  typedef enum logic [1:0] {
    CAP_IDLE  = 2'd0,
    CAP_ARMED = 2'd1,
    CAP_RUN   = 2'd2
  } cap_state_e;

  // Arithmetic shift, then saturation to nine bits.
  // The dropped low bits are the rounding toward minus infinity.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic out_t scale(logic signed [SAMPLE_W-1:0] value);
    shifted_t shifted;
    shifted = value[SAMPLE_W-1:DROP];
    if (shifted > OUT_MAX) begin
      return out_t'(OUT_MAX);
    end else if (shifted < OUT_MIN) begin
      return out_t'(OUT_MIN);
    end
    return out_t'(shifted);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // DECISION STAGE
  logic dec_valid_r;
  logic [CH_W-1:0] dec_chan_r;
  epoch_t dec_epoch_r;
  cplx_t dec_sample_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_valid_r <= 1'b0;
    end else begin
      dec_valid_r <= i_dec_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    dec_chan_r   <= i_dec.chan[CH_W-1:0];
    dec_epoch_r  <= i_dec.epoch;
    dec_sample_r <= i_dec.slicer_in;
  end

  // ENTRY STAGE
  logic entry_valid_r;
  logic [CH_W-1:0] entry_chan_r;
  epoch_t entry_epoch_r;
  logic [ENTRY_W-1:0] entry_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_valid_r <= 1'b0;
    end else begin
      entry_valid_r <= dec_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    entry_chan_r  <= dec_chan_r;
    entry_epoch_r <= dec_epoch_r;
    entry_r       <= {scale(dec_sample_r.im), scale(dec_sample_r.re)};
  end

  // CAPTURE CONTROL
  cap_state_e state_r;
  logic [CH_W-1:0] chan_r;
  logic wait_lock_r;
  epoch_t epoch_r;
  logic [ENTRY_W-1:0] hold_r;
  logic half_r;
  logic [COUNT_W-1:0] entries_r;
  logic done_r;
  logic cut_r;
  logic match;
  logic first;
  logic restarted;
  logic write;
  logic complete;

  assign match = entry_valid_r && (entry_chan_r == chan_r) && (entry_epoch_r == i_epoch[chan_r]);
  assign first = (state_r == CAP_ARMED) && match && (!wait_lock_r || i_eq_dd[chan_r]);
  assign restarted = (state_r == CAP_RUN) && (i_epoch[chan_r] != epoch_r);
  assign write = (state_r == CAP_RUN) && !restarted && match && half_r;
  assign complete = write && (entries_r == COUNT_W'(ENTRIES - 2));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= CAP_IDLE;
      chan_r      <= '0;
      wait_lock_r <= 1'b0;
      epoch_r     <= '0;
      half_r      <= 1'b0;
      entries_r   <= '0;
      done_r      <= 1'b0;
      cut_r       <= 1'b0;
    end else if (i_start) begin
      state_r     <= CAP_ARMED;
      chan_r      <= i_start_chan;
      wait_lock_r <= i_start_wait_lock;
      half_r      <= 1'b0;
      entries_r   <= '0;
      done_r      <= 1'b0;
      cut_r       <= 1'b0;
    end else begin
      if (first) begin
        state_r <= CAP_RUN;
        epoch_r <= entry_epoch_r;
        half_r  <= 1'b1;
      end else if (restarted) begin
        state_r <= CAP_IDLE;
        cut_r   <= 1'b1;
      end else if (state_r == CAP_RUN && match) begin
        half_r <= !half_r;
        if (write) begin
          entries_r <= entries_r + COUNT_W'(2);
        end
        if (complete) begin
          state_r <= CAP_IDLE;
          done_r  <= 1'b1;
        end
      end
    end
  end

  // The held entry is data, and half_r says whether it is valid.
  always_ff @(posedge i_clk) begin
    if (match && !half_r) begin
      hold_r <= entry_r;
    end
  end

  // CAPTURE RAM
  logic               read_fire;
  logic               read_busy_r;
  logic               read_half_r;
  logic               ram_ce;
  logic [WORD_AW-1:0] ram_addr;
  logic [ WORD_W-1:0] ram_wdata;
  logic [ WORD_W-1:0] ram_rdata;

  assign read_fire = i_read_req && !read_busy_r && (state_r == CAP_IDLE) && !i_start;
  assign ram_ce = write || read_fire;
  assign ram_addr = write ? entries_r[INDEX_W-1:1] : i_read_index[INDEX_W-1:1];
  assign ram_wdata = {entry_r, hold_r};

  dh_ram_sp #(
      .DEPTH(WORDS),
      .WIDTH(WORD_W),
      .MACRO("fakeram7_2048x39")
  ) u_ram (
      .i_clk  (i_clk),
      .i_ce   (ram_ce),
      .i_we   (write),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_busy_r <= 1'b0;
    end else begin
      read_busy_r <= read_fire;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_fire) begin
      read_half_r <= i_read_index[0];
    end
  end

  // WINDOW WORD
  logic [ENTRY_W-1:0] read_entry;
  out_t read_i;
  out_t read_q;

  assign read_entry = read_half_r ? ram_rdata[WORD_W-1:ENTRY_W] : ram_rdata[ENTRY_W-1:0];
  assign read_i = read_entry[SAMPLE_OUT_W-1:0];
  assign read_q = read_entry[ENTRY_W-1:SAMPLE_OUT_W];
  assign o_read_ack = read_busy_r;
  assign o_read_data = {16'(read_q), 16'(read_i)};

  // PROGRESS
  assign o_busy = (state_r != CAP_IDLE);
  assign o_done = done_r;
  assign o_cut = cut_r;
  assign o_entries = entries_r;
  assign o_end = complete || restarted;
  assign o_end_chan = chan_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_read_while_writing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(write && read_fire));

  a_read_only_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read_req |-> !o_busy);

  a_entries_even :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !entries_r[0] && entries_r <= COUNT_W'(ENTRIES));

  a_done_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_r |-> entries_r == COUNT_W'(ENTRIES));

  a_done_or_cut :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(done_r && cut_r));

  a_dec_chan_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dec_valid |-> 4'(i_dec.chan) < 4'(NUM_CHANNELS));
`endif

endmodule
