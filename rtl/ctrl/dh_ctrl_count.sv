// Saturating event counters per channel with the snapshot store.
module dh_ctrl_count
  import dh_pkg::*;
  import dh_ctrl_pkg::*;
#(
    parameter int NUM_CHANNELS = 8,
    localparam int CH_W = $clog2(NUM_CHANNELS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // EVENTS
    input logic        i_in_drop_valid,
    input chan_t       i_in_drop_chan,
    input logic        i_fifo_err_valid,
    input chan_t       i_fifo_err_chan,
    input logic        i_rs_valid,
    input chan_t       i_rs_chan,
    input logic        i_rs_fail,
    input logic  [3:0] i_rs_bytes,
    input logic  [6:0] i_rs_bits,
    input logic        i_ring_drop_valid,
    input chan_t       i_ring_drop_chan,
    input logic        i_sent_valid,
    input chan_t       i_sent_chan,
    input logic        i_lost_valid,
    input chan_t       i_lost_chan,
    input logic  [3:0] i_lost_count,

    // SNAPSHOT
    input logic            i_snapshot,
    input logic            i_snapshot_clear,
    input logic [CH_W-1:0] i_snapshot_chan,

    // SNAPSHOT READ, ISSUED IN THE APB SETUP CYCLE, DATA IN THE NEXT
    input  logic                               i_read,
    input  logic [        CH_W-1:0]            i_read_chan,
    output logic [NUM_COUNTERS-1:0][CNT_W-1:0] o_read_snap,

    // REGISTERED EVENTS AND SATURATION
    output logic  [NUM_COUNTERS-1:0] o_event_valid,
    output chan_t [NUM_COUNTERS-1:0] o_event_chan,
    output logic  [NUM_CHANNELS-1:0] o_saturated
);

  // EVENT INPUT STAGE
  logic  [NUM_COUNTERS-1:0]                event_valid_r;
  chan_t [NUM_COUNTERS-1:0]                event_chan_r;
  logic  [NUM_COUNTERS-1:0][CNT_INC_W-1:0] event_inc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_valid_r <= '0;
    end else begin
      event_valid_r[CNT_IN_DROPS]    <= i_in_drop_valid;
      event_valid_r[CNT_FIFO_ERRORS] <= i_fifo_err_valid;
      event_valid_r[CNT_PKTS_SENT]   <= i_sent_valid;
      event_valid_r[CNT_CORR_BYTES]  <= i_rs_valid && !i_rs_fail;
      event_valid_r[CNT_CORR_BITS]   <= i_rs_valid && !i_rs_fail;
      event_valid_r[CNT_UNCORR_PKTS] <= i_rs_valid && i_rs_fail;
      event_valid_r[CNT_RING_DROPS]  <= i_ring_drop_valid;
      event_valid_r[CNT_DEINT_LOST]  <= i_lost_valid && (i_lost_count != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    event_chan_r[CNT_IN_DROPS]    <= i_in_drop_chan;
    event_chan_r[CNT_FIFO_ERRORS] <= i_fifo_err_chan;
    event_chan_r[CNT_PKTS_SENT]   <= i_sent_chan;
    event_chan_r[CNT_CORR_BYTES]  <= i_rs_chan;
    event_chan_r[CNT_CORR_BITS]   <= i_rs_chan;
    event_chan_r[CNT_UNCORR_PKTS] <= i_rs_chan;
    event_chan_r[CNT_RING_DROPS]  <= i_ring_drop_chan;
    event_chan_r[CNT_DEINT_LOST]  <= i_lost_chan;
    event_inc_r[CNT_IN_DROPS]     <= CNT_INC_W'(1);
    event_inc_r[CNT_FIFO_ERRORS]  <= CNT_INC_W'(1);
    event_inc_r[CNT_PKTS_SENT]    <= CNT_INC_W'(1);
    event_inc_r[CNT_CORR_BYTES]   <= CNT_INC_W'(i_rs_bytes);
    event_inc_r[CNT_CORR_BITS]    <= i_rs_bits;
    event_inc_r[CNT_UNCORR_PKTS]  <= CNT_INC_W'(1);
    event_inc_r[CNT_RING_DROPS]   <= CNT_INC_W'(1);
    event_inc_r[CNT_DEINT_LOST]   <= CNT_INC_W'(i_lost_count);
  end

  // COUNTERS
  // One saturating adder per counter kind, shared by the channels, since each
  // event source names one channel per cycle.
  logic [NUM_CHANNELS-1:0][NUM_COUNTERS-1:0][CNT_W-1:0] count_r;
  logic [NUM_COUNTERS-1:0][CNT_W-1:0] count_sum;
  logic [NUM_COUNTERS-1:0] count_full;
  logic [NUM_CHANNELS-1:0][NUM_COUNTERS-1:0] hit;

  always_comb begin
    for (int k = 0; k < NUM_COUNTERS; k++) begin
      logic [CNT_W:0] sum;
      sum = {1'b0, count_r[event_chan_r[k][CH_W-1:0]][k]} + (CNT_W + 1)'(event_inc_r[k]);
      count_sum[k] = sum[CNT_W] ? '1 : sum[CNT_W-1:0];
      count_full[k] = (count_sum[k] == '1);
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int k = 0; k < NUM_COUNTERS; k++) begin
        hit[c][k] = event_valid_r[k] && (event_chan_r[k][CH_W-1:0] == CH_W'(c));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        for (int k = 0; k < NUM_COUNTERS; k++) begin
          if (i_snapshot && i_snapshot_clear && i_snapshot_chan == CH_W'(c)) begin
            count_r[c][k] <= hit[c][k] ? CNT_W'(event_inc_r[k]) : '0;
          end else if (hit[c][k]) begin
            count_r[c][k] <= count_sum[k];
          end
        end
      end
    end
  end

  // SATURATION
  // A counter cleared in this cycle holds only the increment, which never
  // reaches the limit, so the flag follows the saturating sum alone.
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      o_saturated[c] = 1'b0;
      for (int k = 0; k < NUM_COUNTERS; k++) begin
        if (hit[c][k] && count_full[k] &&
            !(i_snapshot && i_snapshot_clear && i_snapshot_chan == CH_W'(c))) begin
          o_saturated[c] = 1'b1;
        end
      end
    end
  end

  // SNAPSHOT STORE
  // One word per channel holds its latched counters. The RAM content is not
  // defined after power-up, so a channel reads zero until its first snapshot
  // since block reset. SNAPSHOT writes and CNT reads are both APB transfers,
  // so they never meet on the port.
  localparam int SNAP_W = NUM_COUNTERS * CNT_W;

  logic [NUM_CHANNELS-1:0] snapped_r;
  logic                    read_snapped_r;
  logic [      SNAP_W-1:0] snap_rdata;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snapped_r <= '0;
      read_snapped_r <= 1'b0;
    end else begin
      if (i_snapshot) begin
        snapped_r[i_snapshot_chan] <= 1'b1;
      end
      if (i_read) begin
        read_snapped_r <= snapped_r[i_read_chan];
      end
    end
  end

  dh_ram_sp #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(SNAP_W),
      .MACRO("fakeram7_64x256")
  ) u_snap (
      .i_clk  (i_clk),
      .i_ce   (i_snapshot || i_read),
      .i_we   (i_snapshot),
      .i_addr (i_snapshot ? i_snapshot_chan : i_read_chan),
      .i_wdata(count_r[i_snapshot_chan]),
      .o_rdata(snap_rdata)
  );

  assign o_read_snap   = read_snapped_r ? snap_rdata : '0;
  assign o_event_valid = event_valid_r;
  assign o_event_chan  = event_chan_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_event_chan_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_in_drop_valid -> 4'(i_in_drop_chan) < 4'(NUM_CHANNELS)) &&
      (i_fifo_err_valid -> 4'(i_fifo_err_chan) < 4'(NUM_CHANNELS)) &&
      (i_rs_valid -> 4'(i_rs_chan) < 4'(NUM_CHANNELS)) &&
      (i_ring_drop_valid -> 4'(i_ring_drop_chan) < 4'(NUM_CHANNELS)) &&
      (i_sent_valid -> 4'(i_sent_chan) < 4'(NUM_CHANNELS)) &&
      (i_lost_valid -> 4'(i_lost_chan) < 4'(NUM_CHANNELS)));

  a_snapshot_read_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_snapshot && i_read))
  else $error("dh_ctrl_count: snapshot write and read in one cycle");

  // Only a CLEAR snapshot takes a live counter down
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_count_check
    for (genvar k = 0; k < NUM_COUNTERS; k++) begin : g_kind
      a_count_never_falls :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_rst_n && !(i_snapshot && i_snapshot_clear && i_snapshot_chan == CH_W'(c)) |=>
          count_r[c][k] >= $past(
          count_r[c][k]
      ));
    end
  end
`endif

endmodule
