// Per-channel packet order, content tags, credit and progress from the packet store to the output port.
module dh_back_props
  import dh_pkg::*;
#(
    parameter int NUM_CHANNELS = 2,
    parameter int WAIT_BOUND = 3,  // cycles a ready channel may wait while the output is idle
    localparam int CH_W = $clog2(NUM_CHANNELS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // RS DECODER SIDE
    // Of the descriptors only the channel is read
    /* verilator lint_off UNUSEDSIGNAL */
    input logic o_rs_valid,
    input logic i_rs_ready,
    input logic [7:0] o_rs_data,
    input logic o_rs_sop,
    input pkt_desc_t o_rs_desc,
    input logic i_fix_valid,
    input logic o_fix_ready,
    input pkt_desc_t i_fix_desc,
    input logic [7:0] i_fix_pos,
    input logic [7:0] i_fix_mask,
    input logic i_done_valid,
    input pkt_desc_t i_done_desc,
    input logic i_done_fail,
    /* verilator lint_on UNUSEDSIGNAL */

    // STORE TO OUTPUT STAGE
    input logic  o_pkt_start,
    input chan_t o_pkt_chan,
    input logic  o_rd_valid,
    input logic  o_rd_ready,
    input logic  o_rd_last,

    // OUTPUT PORT AND CREDIT
    input live_t [NUM_CHANNELS-1:0] i_live,
    input logic o_m_tvalid,
    input logic i_m_tready,
    input logic [7:0] o_m_tdata,
    input logic o_m_tlast,
    input logic [CH_W-1:0] o_m_tdest,
    input logic o_m_tuser,
    input logic i_credit_valid,
    input logic [CH_W-1:0] i_credit_chan
);

  localparam int SEQ_W = 8 - CH_W;  // byte 1 of a packet carries {channel, sequence}
  localparam int WINDOW = 8;  // more than a ring of packets in flight per channel
  localparam int WIN_W = $clog2(WINDOW);
  localparam int RS_INDEX_W = $clog2(PKT_BYTES);
  localparam int OUT_INDEX_W = $clog2(TS_BYTES);
  localparam logic [7:0] SYNC_BYTE = 8'h47;
  localparam logic [7:0] PRBS_FIRST = 8'h03;  // first descrambling byte of group 0
  localparam int CREDIT_W = 8;

  typedef logic [SEQ_W-1:0] seq_t;

  // RS STREAM
  logic rs_take;
  logic [RS_INDEX_W-1:0] rs_index_r;
  logic [7:0] rs_tag_r;
  seq_t [NUM_CHANNELS-1:0] rs_seq_r;  // next packet each channel must send to the decoder
  logic rs_tag_chan;
  seq_t rs_tag_seq;

  assign rs_take = o_rs_valid && i_rs_ready;
  assign rs_tag_chan = (o_rs_data[7-:CH_W] == o_rs_desc.chan[CH_W-1:0]);
  assign rs_tag_seq = o_rs_data[SEQ_W-1:0];

  // DECODED PACKETS
  // Byte 1 as it must leave the store, after every fix of the packet
  logic [NUM_CHANNELS-1:0][WINDOW-1:0][7:0] fixed_byte_r;
  logic [NUM_CHANNELS-1:0][WINDOW-1:0] fail_r;
  seq_t [NUM_CHANNELS-1:0] done_count_r;
  seq_t [NUM_CHANNELS-1:0] start_count_r;
  logic fix_take;
  logic [CH_W-1:0] fix_chan;
  logic [CH_W-1:0] done_chan;
  logic fix_busy_r;  // from an accepted fix until the store is ready again
  logic [CH_W-1:0] fix_busy_chan_r;

  assign fix_take  = i_fix_valid && o_fix_ready;
  assign fix_chan  = i_fix_desc.chan[CH_W-1:0];
  assign done_chan = i_done_desc.chan[CH_W-1:0];

  // OUTPUT PORT
  logic out_take;
  logic [OUT_INDEX_W-1:0] out_index_r;
  logic [CH_W-1:0] out_dest_r;
  seq_t [NUM_CHANNELS-1:0] out_count_r;
  logic [WIN_W-1:0] out_slot;
  logic [7:0] out_byte1;
  logic out_fail;

  assign out_take  = o_m_tvalid && i_m_tready;
  assign out_slot  = WIN_W'(out_count_r[o_m_tdest]);
  assign out_fail  = fail_r[o_m_tdest][out_slot];
  assign out_byte1 = (fixed_byte_r[o_m_tdest][out_slot] ^ PRBS_FIRST) | {out_fail, 7'd0};

  // CREDIT AND PROGRESS
  logic live_r;
  logic [NUM_CHANNELS-1:0][CREDIT_W-1:0] credit_r;
  logic [NUM_CHANNELS-1:0] credit_ok;
  logic [NUM_CHANNELS-1:0] waiting;
  logic sending_r;  // from a start until the store's last byte is taken
  logic [NUM_CHANNELS-1:0] passed_r;  // another channel started while this one waited
  logic [NUM_CHANNELS-1:0][$clog2(WAIT_BOUND+1)-1:0] idle_wait_r;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_waiting
    assign credit_ok[c] = !i_live[c].credit_enable || (credit_r[c] != '0);
    assign waiting[c] = (done_count_r[c] != start_count_r[c]) && credit_ok[c] &&
        !(fix_busy_r && (fix_busy_chan_r == CH_W'(c))) && !(fix_take && (fix_chan == CH_W'(c)));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rs_index_r <= '0;
      fix_busy_r <= 1'b0;
      out_index_r <= '0;
      live_r <= 1'b0;
      sending_r <= 1'b0;
      passed_r <= '0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        rs_seq_r[c] <= '0;
        done_count_r[c] <= '0;
        start_count_r[c] <= '0;
        out_count_r[c] <= '0;
        credit_r[c] <= '0;
        idle_wait_r[c] <= '0;
      end
    end else begin
      live_r <= 1'b1;

      // RS stream order
      if (rs_take) begin
        rs_index_r <= (rs_index_r == RS_INDEX_W'(PKT_BYTES - 1)) ? '0 : rs_index_r + 1'b1;
        if (rs_index_r == RS_INDEX_W'(1)) begin
          rs_seq_r[o_rs_desc.chan[CH_W-1:0]] <= rs_tag_seq + 1'b1;
        end
      end

      // Fix in flight
      if (fix_take) begin
        fix_busy_r <= 1'b1;
        fix_busy_chan_r <= fix_chan;
      end else if (o_fix_ready) begin
        fix_busy_r <= 1'b0;
      end

      if (i_done_valid) begin
        done_count_r[done_chan] <= done_count_r[done_chan] + 1'b1;
      end

      // Output packets
      if (out_take) begin
        out_index_r <= o_m_tlast ? '0 : out_index_r + 1'b1;
        if (out_index_r == '0) begin
          out_dest_r <= o_m_tdest;
        end
        if (o_m_tlast) begin
          out_count_r[o_m_tdest] <= out_count_r[o_m_tdest] + 1'b1;
        end
      end

      // Credit as the sink sees it
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (i_credit_valid && live_r && (i_credit_chan == CH_W'(c)) &&
            !(o_pkt_start && (o_pkt_chan == chan_t'(c)) && i_live[c].credit_enable)) begin
          if (credit_r[c] != '1) credit_r[c] <= credit_r[c] + 1'b1;
        end else if (!(i_credit_valid && live_r && (i_credit_chan == CH_W'(c))) &&
                     o_pkt_start && (o_pkt_chan == chan_t'(c)) && i_live[c].credit_enable) begin
          credit_r[c] <= credit_r[c] - 1'b1;
        end
      end

      // Progress
      if (o_pkt_start) begin
        sending_r <= 1'b1;
        start_count_r[o_pkt_chan[CH_W-1:0]] <= start_count_r[o_pkt_chan[CH_W-1:0]] + 1'b1;
      end else if (o_rd_valid && o_rd_ready && o_rd_last) begin
        sending_r <= 1'b0;
      end
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (!waiting[c] || (o_pkt_start && (o_pkt_chan == chan_t'(c)))) begin
          passed_r[c] <= 1'b0;
        end else if (o_pkt_start) begin
          passed_r[c] <= 1'b1;
        end
        if (waiting[c] && !sending_r && !o_pkt_start) begin
          idle_wait_r[c] <= idle_wait_r[c] + 1'b1;
        end else begin
          idle_wait_r[c] <= '0;
        end
      end
    end
  end

  // The table needs no reset, since an entry is read only after its done
  always_ff @(posedge i_clk) begin
    if (rs_take && (rs_index_r == RS_INDEX_W'(1))) begin
      rs_tag_r <= o_rs_data;
    end
    if (rs_take && (rs_index_r == RS_INDEX_W'(PKT_BYTES - 1))) begin
      fixed_byte_r[o_rs_desc.chan[CH_W-1:0]][WIN_W'(rs_tag_r[SEQ_W-1:0])] <= rs_tag_r;
    end
    if (fix_take && (i_fix_pos == 8'd1)) begin
      fixed_byte_r[fix_chan][WIN_W'(done_count_r[fix_chan])] <=
          fixed_byte_r[fix_chan][WIN_W'(done_count_r[fix_chan])] ^ i_fix_mask;
    end
    if (i_done_valid) begin
      fail_r[done_chan][WIN_W'(done_count_r[done_chan])] <= i_done_fail;
    end
  end

  // PROPERTIES OF ONE EXPRESSION
  // The decoder receives each channel's packets once and in completion order
  a_rs_sop :
  assert property (@(posedge i_clk) !(i_rst_n && rs_take) || (o_rs_sop == (rs_index_r == '0)));

  a_rs_order :
  assert property (@(posedge i_clk)
    !(i_rst_n && rs_take && (rs_index_r == RS_INDEX_W'(1))) ||
    (rs_tag_chan && (rs_tag_seq == rs_seq_r[o_rs_desc.chan[CH_W-1:0]])));

  // Each packet leaves whole on its own channel, once and in order
  a_out_last :
  assert property (@(posedge i_clk)
    !(i_rst_n && out_take) || (o_m_tlast == (out_index_r == OUT_INDEX_W'(TS_BYTES - 1))));

  a_out_dest :
  assert property (@(posedge i_clk)
    !(i_rst_n && out_take && (out_index_r != '0)) || (o_m_tdest == out_dest_r));

  a_out_sync :
  assert property (@(posedge i_clk)
    !(i_rst_n && out_take && (out_index_r == '0)) || (o_m_tdata == SYNC_BYTE));

  a_out_decoded :
  assert property (@(posedge i_clk)
    !(i_rst_n && out_take && (out_index_r == '0)) || (out_count_r[o_m_tdest] != done_count_r[o_m_tdest]));

  a_out_order :
  assert property (@(posedge i_clk)
    !(i_rst_n && out_take && (out_index_r == OUT_INDEX_W'(1))) || (o_m_tdata == out_byte1));

  a_out_fail :
  assert property (@(posedge i_clk) !(i_rst_n && out_take) || (o_m_tuser == out_fail));

  // Credit and round robin
  a_start_credit :
  assert property (@(posedge i_clk) !(i_rst_n && o_pkt_start) || credit_ok[o_pkt_chan[CH_W-1:0]]);

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_progress
    a_passed_once :
    assert property (@(posedge i_clk)
      !(i_rst_n && waiting[c] && passed_r[c] && o_pkt_start) || (o_pkt_chan == chan_t'(c)));

    a_idle_wait :
    assert property (@(posedge i_clk) !i_rst_n || (32'(idle_wait_r[c]) < WAIT_BOUND));
  end

  // REACHABILITY
  c_packet_out :
  cover property (@(posedge i_clk) i_rst_n && out_take && o_m_tlast);

  // The same point as an assertion that must fail, for the bit-level engine,
  // which finds the trace in a fraction of the time of the cover search
`ifdef FORMAL_REACH
  r_packet_out :
  assert property (@(posedge i_clk) !(i_rst_n && out_take && o_m_tlast));
`endif

  // CONCURRENT FORM
`ifndef FORMAL
  sa_out_packet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (out_take && (out_index_r == '0)) |->
      (o_m_tdata == SYNC_BYTE) && (out_count_r[o_m_tdest] != done_count_r[o_m_tdest]) ##1
      (out_take [-> 1]) ##0 ((o_m_tdata == out_byte1) && (o_m_tdest == out_dest_r)))
  else
    $error(
        "dh_back_props: packet %0d of channel %0d out of order", out_count_r[o_m_tdest], o_m_tdest
    );

  sa_out_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (out_take && (out_index_r == '0)) |-> ##1 (out_take [-> TS_BYTES - 1]) ##0 o_m_tlast)
  else $error("dh_back_props: packet without its last beat at byte %0d", TS_BYTES);

  sa_out_fail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_take |-> (o_m_tuser == out_fail))
  else $error("dh_back_props: TUSER differs from the decoder's fail flag");

  sa_rs_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (rs_take && o_rs_sop) |-> ##1 (rs_take [-> 1]) ##0
      (rs_tag_chan && (rs_tag_seq == rs_seq_r[o_rs_desc.chan[CH_W-1:0]])))
  else $error("dh_back_props: packet sent to the decoder out of order");

  sa_start_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pkt_start |-> credit_ok[o_pkt_chan[CH_W-1:0]])
  else $error("dh_back_props: channel %0d started without credit", o_pkt_chan);

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_progress_sva
    logic own_start;
    logic passed;

    assign own_start = o_pkt_start && (o_pkt_chan == chan_t'(c));
    assign passed = waiting[c] && o_pkt_start && !own_start;

    sa_round_robin :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      not (passed ##1 (waiting[c] && !own_start) [* 0:$] ##1 passed))
    else $error("dh_back_props: channel %0d passed over twice", c);

    sa_idle_wait :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      not ((waiting[c] && !sending_r && !o_pkt_start) [* WAIT_BOUND]))
    else $error("dh_back_props: channel %0d waits at an idle output", c);
  end
`endif

endmodule
