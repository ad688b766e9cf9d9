// Packet store: a ring of packet slots per channel in one single-port RAM, shared by input, RS decoder and output.
module dh_pktbuf
  import dh_pkg::*;
#(
    parameter int NUM_CHANNELS = 8,
    localparam int CH_W = $clog2(NUM_CHANNELS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic   [NUM_CHANNELS-1:0] i_restart,
    input epoch_t [NUM_CHANNELS-1:0] i_epoch,

    input logic  i_byte_valid,
    input byte_t i_byte,

    // RS DECODER
    output logic            o_rs_valid,
    input  logic            i_rs_ready,
    output logic      [7:0] o_rs_data,
    output logic            o_rs_sop,
    output pkt_desc_t       o_rs_desc,

    // The group is kept with the slot, so the decoder's copy in the fix and
    // done descriptors is not read
    // verilator lint_off UNUSEDSIGNAL
    input  logic            i_fix_valid,
    output logic            o_fix_ready,
    input  pkt_desc_t       i_fix_desc,
    input  logic      [7:0] i_fix_pos,
    input  logic      [7:0] i_fix_mask,

    input logic      i_done_valid,
    input pkt_desc_t i_done_desc,
    input logic      i_done_fail,
    // verilator lint_on UNUSEDSIGNAL

    // OUTPUT
    output logic  [NUM_CHANNELS-1:0] o_pkt_ready,
    input  logic                     i_pkt_start,
    input  chan_t                    i_pkt_chan,

    output logic        o_rd_valid,
    input  logic        i_rd_ready,
    output logic  [7:0] o_rd_data,
    output logic        o_rd_last,
    output chan_t       o_rd_chan,
    output logic        o_rd_fail,
    output logic  [2:0] o_rd_group,

    output logic  o_drop_valid,
    output chan_t o_drop_chan
);

  // GEOMETRY
  localparam int SLOT_W = $clog2(RING_SLOTS);
  localparam int LANES = 4;  // bytes per RAM word
  localparam int LANE_W = $clog2(LANES);
  localparam int HOLD_W = 8 * (LANES - 1);  // bytes gathered ahead of the word write
  localparam int SLOT_WORDS = PKT_BYTES / LANES;  // 51
  localparam int TS_WORDS = TS_BYTES / LANES;  // 47
  localparam int WORD_INDEX_W = 6;  // word within a slot, slots padded to 64 words
  localparam int ADDR_W = CH_W + SLOT_W + WORD_INDEX_W;
  localparam int COUNT_W = $clog2(RING_SLOTS + 1);
  localparam int QUEUE_DEPTH = NUM_CHANNELS * RING_SLOTS;  // one entry per slot can never overflow
  localparam int QPTR_W = $clog2(QUEUE_DEPTH);
  localparam int QCOUNT_W = $clog2(QUEUE_DEPTH + 1);

  typedef enum logic [1:0] {
    FIX_IDLE  = 2'd0,
    FIX_READ  = 2'd1,
    FIX_WAIT  = 2'd2,
    FIX_WRITE = 2'd3
  } fix_state_e;

  typedef enum logic [1:0] {
    OWNER_NONE = 2'd0,
    OWNER_RS   = 2'd1,
    OWNER_FIX  = 2'd2,
    OWNER_OUT  = 2'd3
  } owner_e;

  // RING STATE
  logic [SLOT_W-1:0] head_r[NUM_CHANNELS];
  logic [SLOT_W-1:0] tail_r[NUM_CHANNELS];
  logic [COUNT_W-1:0] count_r[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] filling_r;
  logic [SLOT_W-1:0] fill_slot_r[NUM_CHANNELS];
  logic [WORD_INDEX_W-1:0] fill_word_r[NUM_CHANNELS];
  logic [LANE_W-1:0] fill_lane_r[NUM_CHANNELS];
  logic [HOLD_W-1:0] hold_r[NUM_CHANNELS];
  logic [RING_SLOTS-1:0] slot_done_r[NUM_CHANNELS];
  logic [RING_SLOTS-1:0] slot_fail_r[NUM_CHANNELS];
  logic [2:0] slot_group_r[NUM_CHANNELS][RING_SLOTS];
  epoch_t slot_epoch_r[NUM_CHANNELS][RING_SLOTS];

  // RAM PORT
  logic ram_ce;
  logic ram_we;
  logic [ADDR_W-1:0] ram_addr;
  logic [31:0] ram_wdata;
  logic [31:0] ram_rdata;

  // INPUT GATHER
  logic [CH_W-1:0] in_chan;
  logic in_current;
  logic in_start;
  logic in_alloc;
  logic in_reuse;
  logic in_drop;
  logic in_take;
  logic [SLOT_W-1:0] in_slot;
  logic [WORD_INDEX_W-1:0] in_word;
  logic [LANE_W-1:0] in_lane;
  logic in_word_done;
  logic in_pkt_done;

  assign in_chan = i_byte.chan[CH_W-1:0];
  assign in_current = i_byte_valid && (i_byte.epoch == i_epoch[in_chan]) && !i_restart[in_chan];
  assign in_start = in_current && i_byte.sop;
  assign in_reuse = in_start && filling_r[in_chan];
  assign in_alloc = in_start && !filling_r[in_chan] && (count_r[in_chan] != COUNT_W'(RING_SLOTS));
  assign in_drop = in_start && !filling_r[in_chan] && (count_r[in_chan] == COUNT_W'(RING_SLOTS));
  assign in_take = in_current && (filling_r[in_chan] || in_alloc);
  assign in_slot = in_alloc ? tail_r[in_chan] : fill_slot_r[in_chan];
  assign in_word = i_byte.sop ? '0 : fill_word_r[in_chan];
  assign in_lane = i_byte.sop ? '0 : fill_lane_r[in_chan];
  assign in_word_done = in_take && (in_lane == LANE_W'(LANES - 1));
  assign in_pkt_done = in_word_done && (in_word == WORD_INDEX_W'(SLOT_WORDS - 1));

  // Word write, issued the cycle after the fourth byte at top priority
  logic wr_pending_r;
  logic [ADDR_W-1:0] wr_addr_r;
  logic [31:0] wr_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_pending_r <= 1'b0;
    end else begin
      wr_pending_r <= in_word_done;
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_word_done) begin
      wr_addr_r <= {in_chan, in_slot, in_word};
      wr_data_r <= {i_byte.data, hold_r[in_chan]};
    end
  end

  // RING DROP
  logic  drop_valid_r;
  chan_t drop_chan_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_valid_r <= 1'b0;
    end else begin
      drop_valid_r <= in_drop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_drop) begin
      drop_chan_r <= i_byte.chan;
    end
  end

  assign o_drop_valid = drop_valid_r;
  assign o_drop_chan  = drop_chan_r;

  // DESCRIPTOR QUEUE
  pkt_desc_t queue_r[QUEUE_DEPTH];
  logic [QPTR_W-1:0] queue_wr_r;
  logic [QPTR_W-1:0] queue_rd_r;
  logic [QCOUNT_W-1:0] queue_count_r;
  pkt_desc_t queue_head;
  logic queue_push;
  logic queue_pop;
  logic queue_head_stale;
  logic rs_start;

  assign queue_push = in_pkt_done;
  assign queue_head = queue_r[queue_rd_r];
  assign queue_head_stale = (queue_head.epoch != i_epoch[queue_head.chan[CH_W-1:0]]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_wr_r <= '0;
      queue_rd_r <= '0;
      queue_count_r <= '0;
    end else begin
      if (queue_push) begin
        queue_wr_r <= queue_wr_r + QPTR_W'(1);
      end
      if (queue_pop) begin
        queue_rd_r <= queue_rd_r + QPTR_W'(1);
      end
      queue_count_r <= queue_count_r + QCOUNT_W'(queue_push) - QCOUNT_W'(queue_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (queue_push) begin
      queue_r[queue_wr_r] <= '{
          chan: i_byte.chan,
          epoch: i_byte.epoch,
          slot: in_slot,
          group: slot_group_r[in_chan][in_slot]
      };
    end
  end

  // RS STREAM
  logic rs_busy;
  logic rs_req;
  logic [WORD_INDEX_W-1:0] rs_req_word;
  logic rs_grant;
  logic rs_rdata_valid;
  pkt_desc_t rs_desc_r;

  assign queue_pop = (queue_count_r != '0) && !rs_busy;
  assign rs_start  = queue_pop && !queue_head_stale;

  always_ff @(posedge i_clk) begin
    if (rs_start) begin
      rs_desc_r <= queue_head;
    end
  end

  // The RS stream needs no last flag, and the output stream no first flag
  // verilator lint_off PINCONNECTEMPTY
  dh_pktbuf_stream #(
      .PKT_WORDS(SLOT_WORDS),
      .DEPTH    (4)
  ) u_rs_stream (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (rs_start),
      .o_busy       (rs_busy),
      .o_req        (rs_req),
      .o_req_word   (rs_req_word),
      .i_grant      (rs_grant),
      .i_rdata_valid(rs_rdata_valid),
      .i_rdata      (ram_rdata),
      .o_valid      (o_rs_valid),
      .i_ready      (i_rs_ready),
      .o_data       (o_rs_data),
      .o_first      (o_rs_sop),
      .o_last       ()
  );

  assign o_rs_desc = rs_desc_r;

  // FIX ENGINE
  fix_state_e fix_state_r;
  logic [CH_W-1:0] fix_chan_r;
  logic [ADDR_W-1:0] fix_addr_r;
  logic [LANE_W-1:0] fix_lane_r;
  logic [7:0] fix_mask_r;
  logic [31:0] fix_data_r;
  logic fix_accept;
  logic fix_current;
  logic fix_read_grant;
  logic fix_write_grant;
  logic [CH_W-1:0] fix_in_chan;

  logic [SLOT_W-1:0] fix_slot;

  assign fix_in_chan = i_fix_desc.chan[CH_W-1:0];
  assign fix_slot = fix_addr_r[WORD_INDEX_W+:SLOT_W];
  assign o_fix_ready = (fix_state_r == FIX_IDLE);
  assign fix_accept = i_fix_valid && o_fix_ready;
  assign fix_current = (i_fix_desc.epoch == i_epoch[fix_in_chan]) &&
      (i_fix_desc.epoch == slot_epoch_r[fix_in_chan][i_fix_desc.slot]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fix_state_r <= FIX_IDLE;
    end else begin
      case (fix_state_r)
        FIX_IDLE:  if (fix_accept && fix_current) fix_state_r <= FIX_READ;
        FIX_READ:  if (fix_read_grant) fix_state_r <= FIX_WAIT;
        FIX_WAIT:  fix_state_r <= FIX_WRITE;
        FIX_WRITE: if (fix_write_grant) fix_state_r <= FIX_IDLE;
        default:   fix_state_r <= FIX_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (fix_accept) begin
      fix_chan_r <= fix_in_chan;
      fix_addr_r <= {fix_in_chan, i_fix_desc.slot, i_fix_pos[WORD_INDEX_W+LANE_W-1:LANE_W]};
      fix_lane_r <= i_fix_pos[LANE_W-1:0];
      fix_mask_r <= i_fix_mask;
    end
    if (fix_state_r == FIX_WAIT) begin
      fix_data_r <= ram_rdata ^ (32'(fix_mask_r) << (8 * fix_lane_r));
    end
  end

  // OUTPUT STREAM
  logic out_busy;
  logic out_req;
  logic [WORD_INDEX_W-1:0] out_req_word;
  logic out_grant;
  logic out_rdata_valid;
  logic out_finish;
  logic [CH_W-1:0] pkt_chan;
  logic [CH_W-1:0] out_chan_r;
  logic [SLOT_W-1:0] out_slot_r;
  chan_t rd_chan_r;
  logic rd_fail_r;
  logic [2:0] rd_group_r;

  assign pkt_chan = i_pkt_chan[CH_W-1:0];

  always_ff @(posedge i_clk) begin
    if (i_pkt_start) begin
      out_chan_r <= pkt_chan;
      out_slot_r <= head_r[pkt_chan];
      rd_chan_r  <= i_pkt_chan;
      rd_fail_r  <= slot_fail_r[pkt_chan][head_r[pkt_chan]];
      rd_group_r <= slot_group_r[pkt_chan][head_r[pkt_chan]];
    end
  end

  assign o_rd_chan  = rd_chan_r;
  assign o_rd_fail  = rd_fail_r;
  assign o_rd_group = rd_group_r;

  dh_pktbuf_stream #(
      .PKT_WORDS(TS_WORDS),
      .DEPTH    (4)
  ) u_out_stream (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (i_pkt_start),
      .o_busy       (out_busy),
      .o_req        (out_req),
      .o_req_word   (out_req_word),
      .i_grant      (out_grant),
      .i_rdata_valid(out_rdata_valid),
      .i_rdata      (ram_rdata),
      .o_valid      (o_rd_valid),
      .i_ready      (i_rd_ready),
      .o_data       (o_rd_data),
      .o_first      (),
      .o_last       (o_rd_last)
  );
  // verilator lint_on PINCONNECTEMPTY

  assign out_finish = o_rd_valid && i_rd_ready && o_rd_last;

  // PORT ARBITER
  // Input writes come at most every third cycle and take the port at once.
  // The fix write-back and the RS stream follow, and the fix read and the
  // output stream alternate in the cycles left.
  logic   rr_out_next_r;
  logic   rr_fix;
  logic   rr_out;
  owner_e owner;
  owner_e owner_r;

  assign fix_write_grant = !wr_pending_r && (fix_state_r == FIX_WRITE);
  assign rs_grant = !wr_pending_r && !fix_write_grant && rs_req;
  assign rr_fix = (fix_state_r == FIX_READ);
  assign rr_out = out_req;
  assign fix_read_grant = !wr_pending_r && !fix_write_grant && !rs_req && rr_fix &&
      (!rr_out || !rr_out_next_r);
  assign out_grant = !wr_pending_r && !fix_write_grant && !rs_req && rr_out &&
      (!rr_fix || rr_out_next_r);

  always_comb begin
    owner = OWNER_NONE;
    ram_we = 1'b0;
    ram_addr = wr_addr_r;
    ram_wdata = wr_data_r;
    if (wr_pending_r) begin
      ram_we = 1'b1;
    end else if (fix_write_grant) begin
      ram_we = 1'b1;
      ram_addr = fix_addr_r;
      ram_wdata = fix_data_r;
    end else if (rs_grant) begin
      owner = OWNER_RS;
      ram_addr = {rs_desc_r.chan[CH_W-1:0], rs_desc_r.slot, rs_req_word};
    end else if (fix_read_grant) begin
      owner = OWNER_FIX;
      ram_addr = fix_addr_r;
    end else if (out_grant) begin
      owner = OWNER_OUT;
      ram_addr = {out_chan_r, out_slot_r, out_req_word};
    end
  end

  assign ram_ce = ram_we || (owner != OWNER_NONE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owner_r <= OWNER_NONE;
      rr_out_next_r <= 1'b0;
    end else begin
      owner_r <= owner;
      if (fix_read_grant) begin
        rr_out_next_r <= 1'b1;
      end else if (out_grant) begin
        rr_out_next_r <= 1'b0;
      end
    end
  end

  assign rs_rdata_valid  = (owner_r == OWNER_RS);
  assign out_rdata_valid = (owner_r == OWNER_OUT);

  dh_ram_sp #(
      .DEPTH(NUM_CHANNELS * RING_SLOTS * (2 ** WORD_INDEX_W)),
      .WIDTH(32),
      .MACRO("fakeram7_2048x39")
  ) u_slots (
      .i_clk  (i_clk),
      .i_ce   (ram_ce),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  // PER-CHANNEL RING
  logic [CH_W-1:0] done_chan;
  logic done_current;
  logic [NUM_CHANNELS-1:0] pkt_ready_r;
  epoch_t [NUM_CHANNELS-1:0] ready_epoch_r;  // epoch the ready was checked against

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_epoch_r <= '0;
    end else begin
      ready_epoch_r <= i_epoch;
    end
  end

  assign done_chan = i_done_desc.chan[CH_W-1:0];
  assign done_current = i_done_valid && (i_done_desc.epoch == i_epoch[done_chan]) &&
      (i_done_desc.epoch == slot_epoch_r[done_chan][i_done_desc.slot]);

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_chan
    logic mine;
    logic alloc;
    logic unfill;
    logic complete;
    logic out_here;
    logic stale_head;
    logic free;
    logic head_ready;

    assign mine = (in_chan == CH_W'(c));
    assign alloc = in_alloc && mine;
    assign unfill = i_restart[c] && filling_r[c];
    assign complete = (count_r[c] > COUNT_W'(filling_r[c]));
    assign out_here = (out_busy && (out_chan_r == CH_W'(c))) || (i_pkt_start && (pkt_chan == CH_W'(c)));
    assign stale_head = complete && (slot_epoch_r[c][head_r[c]] != i_epoch[c]) && !out_here;
    assign free = (out_finish && (out_chan_r == CH_W'(c))) || stale_head;
    assign head_ready = complete && slot_done_r[c][head_r[c]] &&
        (slot_epoch_r[c][head_r[c]] == i_epoch[c]) &&
        !((fix_state_r != FIX_IDLE) && (fix_chan_r == CH_W'(c)) && (fix_slot == head_r[c]));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        head_r[c] <= '0;
        tail_r[c] <= '0;
        count_r[c] <= '0;
        filling_r[c] <= 1'b0;
        fill_slot_r[c] <= '0;
        fill_word_r[c] <= '0;
        fill_lane_r[c] <= '0;
        slot_done_r[c] <= '0;
        slot_fail_r[c] <= '0;
        pkt_ready_r[c] <= 1'b0;
      end else begin
        // Ring pointers
        if (free) begin
          head_r[c] <= head_r[c] + SLOT_W'(1);
        end
        if (alloc) begin
          tail_r[c] <= tail_r[c] + SLOT_W'(1);
        end else if (unfill) begin
          tail_r[c] <= tail_r[c] - SLOT_W'(1);
        end
        count_r[c] <= count_r[c] + COUNT_W'(alloc) - COUNT_W'(free) - COUNT_W'(unfill);

        // Filling
        if (unfill) begin
          filling_r[c] <= 1'b0;
        end else if (in_take && mine) begin
          filling_r[c]   <= !in_pkt_done;
          fill_slot_r[c] <= in_slot;
          fill_word_r[c] <= in_word + WORD_INDEX_W'(in_word_done);
          fill_lane_r[c] <= in_lane + LANE_W'(1);
        end

        // Slot status
        if (in_start && mine && (in_alloc || in_reuse)) begin
          slot_done_r[c][in_slot] <= 1'b0;
        end
        if (done_current && (done_chan == CH_W'(c))) begin
          slot_done_r[c][i_done_desc.slot] <= 1'b1;
          slot_fail_r[c][i_done_desc.slot] <= i_done_fail;
        end

        pkt_ready_r[c] <= head_ready && !out_busy && !i_pkt_start;
      end
    end

    always_ff @(posedge i_clk) begin
      // The last byte of a word goes straight to the RAM and is not held
      if (in_take && mine && !in_word_done) begin
        hold_r[c][8*in_lane+:8] <= i_byte.data;
      end
      if (in_start && mine && (in_alloc || in_reuse)) begin
        slot_group_r[c][in_slot] <= i_byte.group;
        slot_epoch_r[c][in_slot] <= i_byte.epoch;
      end
    end

    // The ready register was checked against the epoch of the cycle before.
    // The epoch moves the cycle after a restart pulse, and also when the
    // channel is disabled without one, so ready is masked in the cycle it moves.
    assign o_pkt_ready[c] = pkt_ready_r[c] && (ready_epoch_r[c] == i_epoch[c]);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // A fix holds back only its own packet, and for a bounded time
  localparam int FIX_CYCLES_MAX = 10;
  logic [3:0] fix_cycles_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (fix_state_r == FIX_IDLE)) begin
      fix_cycles_r <= '0;
    end else if (fix_cycles_r != '1) begin
      fix_cycles_r <= fix_cycles_r + 4'd1;
    end
  end

  a_fix_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fix_cycles_r < 4'(FIX_CYCLES_MAX))
  else $error("dh_pktbuf: a fix took more than %0d cycles", FIX_CYCLES_MAX);

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_chan_checks
    a_count_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r[c] <= COUNT_W'(RING_SLOTS))
    else $error("dh_pktbuf: channel %0d holds more than %0d slots", c, RING_SLOTS);

    a_ring_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        tail_r[c] == SLOT_W'(head_r[c] + SLOT_W'(count_r[c])))
    else $error("dh_pktbuf: ring pointers of channel %0d disagree with its count", c);
  end

  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_count_r <= QCOUNT_W'(QUEUE_DEPTH))
  else $error("dh_pktbuf: descriptor queue overflow");

  a_byte_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_byte_valid |=> !i_byte_valid [* 2])
  else $error("dh_pktbuf: input bytes closer than 3 cycles");

  a_no_write_collision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_pending_r |-> !in_word_done)
  else $error("dh_pktbuf: word write while the previous one is pending");

  a_whole_packets :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !in_reuse)
  else $error("dh_pktbuf: sync byte of channel %0d inside an open packet", in_chan);

  a_start_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pkt_start |-> o_pkt_ready[pkt_chan] && !out_busy)
  else $error("dh_pktbuf: start of channel %0d without a ready packet", pkt_chan);

  a_start_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pkt_start |-> !i_restart[pkt_chan] &&
      (slot_epoch_r[pkt_chan][head_r[pkt_chan]] == i_epoch[pkt_chan]))
  else $error("dh_pktbuf: start of a stale or restarting packet of channel %0d", pkt_chan);

  a_fix_pos :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fix_valid |-> i_fix_pos < 8'(PKT_BYTES))
  else $error("dh_pktbuf: fix position %0d beyond the packet", i_fix_pos);

  a_fix_before_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fix_accept && fix_current |-> !slot_done_r[fix_in_chan][i_fix_desc.slot])
  else $error("dh_pktbuf: fix after done for channel %0d", fix_in_chan);

  a_rs_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_rs_valid && !i_rs_ready |=> o_rs_valid && $stable(
      o_rs_data
  ) && $stable(
      o_rs_desc
  ))
  else $error("dh_pktbuf: RS stream changed while stalled");

  a_rd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_rd_valid && !i_rd_ready |=> o_rd_valid && $stable(
      o_rd_data
  ) && $stable(
      o_rd_last
  ))
  else $error("dh_pktbuf: output stream changed while stalled");
`endif

endmodule
