// Packet store and output stage at two channels, fed by tagged packets and an abstract RS decoder.
module dh_back_harness
  import dh_pkg::*;
#(
    parameter int NUM_CHANNELS = 2,
    localparam int CH_W = $clog2(NUM_CHANNELS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // SOURCE
    input logic i_byte_req,
    input logic [CH_W-1:0] i_byte_chan,
    input logic [7:0] i_byte_data,

    // ABSTRACT DECODER
    input logic i_rs_ready,
    input logic i_fix_req,
    input logic [7:0] i_fix_pos,
    input logic [7:0] i_fix_mask,
    input logic i_done_req,
    input logic i_done_fail,

    // SINK
    input logic [NUM_CHANNELS-1:0] i_credit_enable,
    input logic i_credit_valid,
    input logic [CH_W-1:0] i_credit_chan,
    input logic i_m_tready
);

  localparam int SEQ_W = 8 - CH_W;
  localparam int INDEX_W = $clog2(PKT_BYTES);
  localparam int RS_SLOTS = 4;  // packets inside the decoder, one per pipeline stage
  localparam int RS_PTR_W = $clog2(RS_SLOTS);

  // SOURCE
  // Bytes come at least three cycles apart in whole packets per channel, and
  // byte 1 of each packet carries its channel and its number among the packets
  // of that channel that were not dropped.
  logic [1:0] gap_r;
  logic [INDEX_W-1:0] index_r[NUM_CHANNELS];
  logic [SEQ_W-1:0] seq_r[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] dropped_r;  // the channel's current packet was dropped
  logic byte_valid;
  byte_t in_byte;
  logic [INDEX_W-1:0] in_index;
  logic drop_valid;
  chan_t drop_chan;

  assign byte_valid = i_rst_n && i_byte_req && (gap_r == '0);
  assign in_index   = index_r[i_byte_chan];

  always_comb begin
    in_byte = '0;
    in_byte.chan = chan_t'(i_byte_chan);
    in_byte.sop = (in_index == '0);
    if (in_index == INDEX_W'(1)) begin
      in_byte.data = {i_byte_chan, seq_r[i_byte_chan]};
    end else begin
      in_byte.data = i_byte_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_r <= '0;
      dropped_r <= '0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        index_r[c] <= '0;
        seq_r[c]   <= '0;
      end
    end else begin
      gap_r <= byte_valid ? 2'd2 : ((gap_r != '0) ? gap_r - 2'd1 : '0);
      if (byte_valid) begin
        index_r[i_byte_chan] <= (in_index == INDEX_W'(PKT_BYTES - 1)) ? '0 : in_index + 1'b1;
        if ((in_index == INDEX_W'(1)) && !dropped_r[i_byte_chan]) begin
          seq_r[i_byte_chan] <= seq_r[i_byte_chan] + 1'b1;
        end
      end
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (drop_valid && (drop_chan == chan_t'(c))) begin
          dropped_r[c] <= 1'b1;
        end else if (byte_valid && in_byte.sop && (i_byte_chan == CH_W'(c))) begin
          dropped_r[c] <= 1'b0;
        end
      end
    end
  end

  // ABSTRACT DECODER
  // Packets are taken whole and finished in order, each with any fixes and a
  // free fail flag.
  logic rs_valid;
  logic rs_ready;
  logic [7:0] rs_data;
  logic rs_sop;
  pkt_desc_t rs_desc;
  logic [INDEX_W-1:0] rs_index_r;
  pkt_desc_t rs_queue_r[RS_SLOTS];
  logic [RS_PTR_W-1:0] rs_wr_r;
  logic [RS_PTR_W-1:0] rs_rd_r;
  logic [RS_PTR_W:0] rs_count_r;
  logic rs_take;
  logic rs_push;
  logic fix_valid;
  logic fix_ready;
  logic done_valid;

  assign rs_ready = i_rs_ready && (rs_count_r != (RS_PTR_W + 1)'(RS_SLOTS));
  assign rs_take = rs_valid && rs_ready;
  assign rs_push = rs_take && (rs_index_r == INDEX_W'(PKT_BYTES - 1));
  assign fix_valid = i_fix_req && (rs_count_r != '0) && (i_fix_pos < 8'(PKT_BYTES));
  assign done_valid = i_done_req && (rs_count_r != '0) && !fix_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rs_index_r <= '0;
      rs_wr_r <= '0;
      rs_rd_r <= '0;
      rs_count_r <= '0;
    end else begin
      if (rs_take) begin
        rs_index_r <= rs_push ? '0 : rs_index_r + 1'b1;
      end
      if (rs_push) begin
        rs_wr_r <= rs_wr_r + 1'b1;
      end
      if (done_valid) begin
        rs_rd_r <= rs_rd_r + 1'b1;
      end
      rs_count_r <= rs_count_r + (RS_PTR_W + 1)'(rs_push) - (RS_PTR_W + 1)'(done_valid);
    end
  end

  always_ff @(posedge i_clk) begin
    if (rs_push) begin
      rs_queue_r[rs_wr_r] <= rs_desc;
    end
  end

  // STORE AND OUTPUT STAGE
  live_t [NUM_CHANNELS-1:0] live;
  logic [NUM_CHANNELS-1:0] pkt_ready;
  logic pkt_start;
  chan_t pkt_chan;
  logic rd_valid;
  logic rd_ready;
  logic [7:0] rd_data;
  logic rd_last;
  chan_t rd_chan;
  logic rd_fail;
  logic [2:0] rd_group;
  logic m_tvalid;
  logic [7:0] m_tdata;
  logic m_tlast;
  logic [CH_W-1:0] m_tdest;
  logic m_tuser;
  /* verilator lint_off UNUSEDSIGNAL */
  logic sent_valid;  // the sink's own count, not a property here
  chan_t sent_chan;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    live = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      live[c].credit_enable = i_credit_enable[c];
    end
  end

  dh_pktbuf #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_pktbuf (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_restart   ('0),
      .i_epoch     ('0),
      .i_byte_valid(byte_valid),
      .i_byte      (in_byte),
      .o_rs_valid  (rs_valid),
      .i_rs_ready  (rs_ready),
      .o_rs_data   (rs_data),
      .o_rs_sop    (rs_sop),
      .o_rs_desc   (rs_desc),
      .i_fix_valid (fix_valid),
      .o_fix_ready (fix_ready),
      .i_fix_desc  (rs_queue_r[rs_rd_r]),
      .i_fix_pos   (i_fix_pos),
      .i_fix_mask  (i_fix_mask),
      .i_done_valid(done_valid),
      .i_done_desc (rs_queue_r[rs_rd_r]),
      .i_done_fail (i_done_fail),
      .o_pkt_ready (pkt_ready),
      .i_pkt_start (pkt_start),
      .i_pkt_chan  (pkt_chan),
      .o_rd_valid  (rd_valid),
      .i_rd_ready  (rd_ready),
      .o_rd_data   (rd_data),
      .o_rd_last   (rd_last),
      .o_rd_chan   (rd_chan),
      .o_rd_fail   (rd_fail),
      .o_rd_group  (rd_group),
      .o_drop_valid(drop_valid),
      .o_drop_chan (drop_chan)
  );

  dh_out #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_out (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_restart     ('0),
      .i_live        (live),
      .i_pkt_ready   (pkt_ready),
      .o_pkt_start   (pkt_start),
      .o_pkt_chan    (pkt_chan),
      .i_rd_valid    (rd_valid),
      .o_rd_ready    (rd_ready),
      .i_rd_data     (rd_data),
      .i_rd_last     (rd_last),
      .i_rd_chan     (rd_chan),
      .i_rd_fail     (rd_fail),
      .i_rd_group    (rd_group),
      .o_m_tvalid    (m_tvalid),
      .i_m_tready    (i_m_tready),
      .o_m_tdata     (m_tdata),
      .o_m_tlast     (m_tlast),
      .o_m_tdest     (m_tdest),
      .o_m_tuser     (m_tuser),
      .i_credit_valid(i_credit_valid),
      .i_credit_chan (i_credit_chan),
      .o_sent_valid  (sent_valid),
      .o_sent_chan   (sent_chan)
  );

  // PROPERTIES
  dh_back_props #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_props (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .o_rs_valid    (rs_valid),
      .i_rs_ready    (rs_ready),
      .o_rs_data     (rs_data),
      .o_rs_sop      (rs_sop),
      .o_rs_desc     (rs_desc),
      .i_fix_valid   (fix_valid),
      .o_fix_ready   (fix_ready),
      .i_fix_desc    (rs_queue_r[rs_rd_r]),
      .i_fix_pos     (i_fix_pos),
      .i_fix_mask    (i_fix_mask),
      .i_done_valid  (done_valid),
      .i_done_desc   (rs_queue_r[rs_rd_r]),
      .i_done_fail   (i_done_fail),
      .o_pkt_start   (pkt_start),
      .o_pkt_chan    (pkt_chan),
      .o_rd_valid    (rd_valid),
      .o_rd_ready    (rd_ready),
      .o_rd_last     (rd_last),
      .i_live        (live),
      .o_m_tvalid    (m_tvalid),
      .i_m_tready    (i_m_tready),
      .o_m_tdata     (m_tdata),
      .o_m_tlast     (m_tlast),
      .o_m_tdest     (m_tdest),
      .o_m_tuser     (m_tuser),
      .i_credit_valid(i_credit_valid),
      .i_credit_chan (i_credit_chan)
  );

  // START IN RESET
  // One reset at the start. A block reset in mid-packet abandons the open
  // packet, which these properties do not follow.
`ifdef FORMAL
  logic past_valid_r = 1'b0;

  always_ff @(posedge i_clk) past_valid_r <= 1'b1;

  always_comb begin
    assume (i_rst_n == past_valid_r);
  end
`endif

endmodule
