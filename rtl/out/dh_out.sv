// Output stage: per-channel credit, round-robin packet choice, descrambling and sync restoration.
module dh_out
  import dh_pkg::*;
  import dh_out_prbs_pkg::*;
#(
    parameter int NUM_CHANNELS = 8,
    localparam int CH_W = $clog2(NUM_CHANNELS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic  [NUM_CHANNELS-1:0] i_restart,
    input live_t [NUM_CHANNELS-1:0] i_live,

    // PACKET STORE
    input  logic  [NUM_CHANNELS-1:0] i_pkt_ready,
    output logic                     o_pkt_start,
    output chan_t                    o_pkt_chan,

    input  logic        i_rd_valid,
    output logic        o_rd_ready,
    input  logic  [7:0] i_rd_data,
    input  logic        i_rd_last,
    input  chan_t       i_rd_chan,
    input  logic        i_rd_fail,
    input  logic  [2:0] i_rd_group,

    // TRANSPORT STREAM
    output logic            o_m_tvalid,
    input  logic            i_m_tready,
    output logic [     7:0] o_m_tdata,
    output logic            o_m_tlast,
    output logic [CH_W-1:0] o_m_tdest,
    output logic            o_m_tuser,

    input logic            i_credit_valid,
    input logic [CH_W-1:0] i_credit_chan,

    output logic  o_sent_valid,
    output chan_t o_sent_chan
);

  localparam int CREDIT_W = 8;
  localparam logic [CREDIT_W-1:0] CREDIT_MAX = '1;
  localparam logic [7:0] SYNC_BYTE = 8'h47;
  localparam int INDEX_W = $clog2(TS_BYTES);

  // RESET RELEASE
  // Nothing is taken in the cycle the reset rises.
  logic live_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= 1'b0;
    end else begin
      live_r <= 1'b1;
    end
  end

  // CREDIT AND CHOICE
  logic [CREDIT_W-1:0] credit_r[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] eligible;
  logic [CH_W-1:0] last_chan_r;
  logic [CH_W-1:0] pick;
  logic pick_found;
  logic busy_r;
  logic credit_return;

  assign credit_return = i_credit_valid && live_r;

  // The store's ready of a restarting channel still names a packet of the
  // old epoch, so the channel is not chosen in its restart cycle. A restart
  // leaves credit alone because it belongs to the sink's buffers.
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_eligible
    assign eligible[c] = i_pkt_ready[c] && !i_restart[c] &&
        (!i_live[c].credit_enable || (credit_r[c] != '0));
  end

  // Round robin, starting after the channel served last
  always_comb begin
    pick = '0;
    pick_found = 1'b0;
    for (int k = NUM_CHANNELS; k >= 1; k--) begin
      if (eligible[CH_W'(32'(last_chan_r)+k)]) begin
        pick = CH_W'(32'(last_chan_r) + k);
        pick_found = 1'b1;
      end
    end
  end

  assign o_pkt_start = live_r && !busy_r && pick_found;
  assign o_pkt_chan  = chan_t'(pick);

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_credit
    logic add;
    logic take;
    assign add  = credit_return && (i_credit_chan == CH_W'(c));
    assign take = o_pkt_start && (pick == CH_W'(c)) && i_live[c].credit_enable;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        credit_r[c] <= '0;
      end else if (add && !take && (credit_r[c] != CREDIT_MAX)) begin
        credit_r[c] <= credit_r[c] + CREDIT_W'(1);
      end else if (take && !add) begin
        credit_r[c] <= credit_r[c] - CREDIT_W'(1);
      end
    end
  end

  // DESCRAMBLER
  logic [PRBS_W-1:0] prbs_r;
  logic [PRBS_W-1:0] prbs_state;
  logic [PRBS_W-1:0] prbs_next;
  logic [7:0] prbs_byte;
  logic [INDEX_W-1:0] index_r;
  logic rd_take;
  logic [7:0] out_data;

  assign rd_take = i_rd_valid && o_rd_ready;
  assign prbs_state = (index_r == INDEX_W'(1)) ? PRBS_START[i_rd_group] : prbs_r;

  always_comb begin
    prbs_next = prbs_state;
    for (int k = 7; k >= 0; k--) begin
      prbs_byte[k] = prbs_next[13] ^ prbs_next[14];
      prbs_next = {prbs_next[13:0], prbs_byte[k]};
    end
  end

  always_comb begin
    if (index_r == '0) begin
      out_data = SYNC_BYTE;
    end else begin
      out_data = i_rd_data ^ prbs_byte;
      if ((index_r == INDEX_W'(1)) && i_rd_fail) begin
        out_data[7] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      last_chan_r <= '1;
      index_r <= '0;
    end else begin
      if (o_pkt_start) begin
        busy_r <= 1'b1;
        last_chan_r <= pick;
        index_r <= '0;
      end else if (rd_take) begin
        index_r <= i_rd_last ? '0 : index_r + INDEX_W'(1);
        if (i_rd_last) begin
          busy_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_take) begin
      prbs_r <= prbs_next;
    end
  end

  // OUTPUT BUFFER
  // Two entries, so o_rd_ready depends on no input of this cycle.
  typedef struct packed {
    logic [7:0]      data;
    logic            last;
    logic [CH_W-1:0] dest;
    logic            user;
  } beat_t;

  beat_t buf_r[2];
  logic [1:0] buf_count_r;
  logic buf_rd_r;
  logic buf_wr_r;
  logic out_take;
  beat_t in_beat;

  assign in_beat = '{
          data: out_data,
          last: i_rd_last,
          dest: i_rd_chan[CH_W-1:0],
          user: i_rd_fail
      };
  assign o_rd_ready = busy_r && (buf_count_r != 2'd2);
  assign out_take = o_m_tvalid && i_m_tready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buf_count_r <= '0;
      buf_rd_r <= 1'b0;
      buf_wr_r <= 1'b0;
    end else begin
      if (rd_take) begin
        buf_wr_r <= !buf_wr_r;
      end
      if (out_take) begin
        buf_rd_r <= !buf_rd_r;
      end
      buf_count_r <= buf_count_r + 2'(rd_take) - 2'(out_take);
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_take) begin
      buf_r[buf_wr_r] <= in_beat;
    end
  end

  // The count clears only at the first edge in reset, so valid is also gated by the reset
  assign o_m_tvalid = (buf_count_r != '0) && i_rst_n;
  assign o_m_tdata  = buf_r[buf_rd_r].data;
  assign o_m_tlast  = buf_r[buf_rd_r].last;
  assign o_m_tdest  = buf_r[buf_rd_r].dest;
  assign o_m_tuser  = buf_r[buf_rd_r].user;

  // SENT PULSE
  logic  sent_valid_r;
  chan_t sent_chan_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_valid_r <= 1'b0;
    end else begin
      sent_valid_r <= out_take && o_m_tlast;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_take && o_m_tlast) begin
      sent_chan_r <= chan_t'(o_m_tdest);
    end
  end

  assign o_sent_valid = sent_valid_r;
  assign o_sent_chan  = sent_chan_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_axis_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_tvalid && !i_m_tready |=> o_m_tvalid && $stable(
      o_m_tdata
  ) && $stable(
      o_m_tlast
  ) && $stable(
      o_m_tdest
  ) && $stable(
      o_m_tuser
  ))
  else $error("dh_out: transport stream beat changed while stalled");

  a_no_valid_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_m_tvalid)
  else $error("dh_out: o_m_tvalid high in reset");

  a_no_valid_at_release :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_m_tvalid)
  else $error("dh_out: o_m_tvalid high in the cycle the reset rises");

  a_rd_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_take |-> i_rd_chan[CH_W-1:0] == last_chan_r)
  else $error("dh_out: byte of channel %0d inside a packet of channel %0d", i_rd_chan, last_chan_r);

  a_last_on_188 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_take |-> i_rd_last == (index_r == INDEX_W'(TS_BYTES - 1)))
  else $error("dh_out: last flag at byte %0d", index_r);

  a_start_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pkt_start |-> !i_live[pick].credit_enable || (credit_r[pick] != '0))
  else $error("dh_out: start of channel %0d without credit", pick);

  a_no_start_on_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pkt_start |-> !i_restart[pick])
  else $error("dh_out: start of channel %0d in its restart cycle", pick);

  a_credit_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_credit_valid |-> 32'(i_credit_chan) < NUM_CHANNELS)
  else $error("dh_out: credit for channel %0d beyond the build", i_credit_chan);
`endif

endmodule
