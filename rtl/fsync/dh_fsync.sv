// Frame sync: finds the sync bytes at any bit alignment and cuts each channel's symbols into packets.
module dh_fsync
  import dh_pkg::*;
#(
    parameter int NUM_CHANNELS = 8,
    localparam int CH_W = $clog2(NUM_CHANNELS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic  [NUM_CHANNELS-1:0] i_restart,
    input live_t [NUM_CHANNELS-1:0] i_live,

    input logic i_sym_valid,
    input sym_t i_sym,

    output logic  o_byte_valid,
    output byte_t o_byte,

    output logic [NUM_CHANNELS-1:0] o_lock
);

  // PACKET GEOMETRY
  localparam int PKT_BITS = 8 * PKT_BYTES;
  localparam int BIT_POS_W = $clog2(PKT_BITS);
  localparam int HISTORY_W = 7;
  localparam int RUN_W = 4;  // as wide as fsync_hits and fsync_misses
  localparam int NBITS_W = 4;  // as wide as the symbol's nbits
  localparam int WINDOW_W = HISTORY_W + SYM_BITS_W;
  localparam logic [7:0] SYNC_BYTE = 8'h47;
  localparam logic [7:0] SYNC_BYTE_INV = 8'hB8;

  typedef enum logic [1:0] {
    SEARCH = 2'd0,
    VERIFY = 2'd1,
    LOCKED = 2'd2
  } sync_state_e;

  typedef enum logic [1:0] {
    GROUP_NONE      = 2'd0,
    GROUP_SET       = 2'd1,  // phase taken from one inverted sync byte
    GROUP_CONFIRMED = 2'd2
  } group_state_e;

  typedef struct packed {
    epoch_t               epoch;
    sync_state_e          state;
    logic [BIT_POS_W-1:0] bit_pos;      // packet bit index of the next bit
    logic [RUN_W-1:0]     run;          // hits while verifying, misses while locked
    logic [HISTORY_W-1:0] history;      // newest bit in bit 0
    group_state_e         group_state;
    logic [2:0]           group;        // index of the packet whose sync byte was seen last
    logic                 open;         // bytes leave
  } chan_state_t;

  localparam chan_state_t FRESH_STATE = '{
      epoch: '0,
      state: SEARCH,
      bit_pos: '0,
      run: '0,
      history: '0,
      group_state: GROUP_NONE,
      group: '0,
      open: 1'b0
  };

  chan_state_t state_r[NUM_CHANNELS];

  // STAGE 1: CHANNEL STATE READ
  logic [CH_W-1:0] in_chan;
  chan_state_t in_state;
  logic s1_valid_r;
  sym_t s1_sym_r;
  chan_state_t s1_state_r;

  assign in_chan = i_sym.chan[CH_W-1:0];

  always_comb begin
    in_state = state_r[in_chan];
    if (i_restart[in_chan] || (in_state.epoch != i_sym.epoch)) begin
      in_state = FRESH_STATE;
    end
    in_state.epoch = i_sym.epoch;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_sym_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_sym_valid) begin
      s1_sym_r   <= i_sym;
      s1_state_r <= in_state;
    end
  end

  // STAGE 2: SEARCH, CHECK AND UPDATE
  logic [CH_W-1:0] s1_chan;
  logic [NBITS_W-1:0] sym_bits;
  logic [WINDOW_W-1:0] window;
  logic [SYM_BITS_W-1:0] pos_valid;
  logic [SYM_BITS_W-1:0] pos_sync;
  logic [2:0] end_offset;
  logic end_in_sym;
  logic [2:0] end_pos;
  logic [7:0] end_byte;
  logic [7:0] byte_index;
  logic [BIT_POS_W:0] bit_pos_sum;
  // The frame sync reads only the two hysteresis fields of the live settings
  // verilator lint_off UNUSEDSIGNAL
  live_t live;
  // verilator lint_on UNUSEDSIGNAL
  logic [RUN_W-1:0] miss_limit;

  chan_state_t next_state;
  logic check;
  logic check_hit;
  logic check_inv;
  logic hunt;
  logic [SYM_BITS_W-1:0] hunt_mask;
  logic found;
  logic [2:0] found_pos;
  logic [7:0] found_byte;
  logic [2:0] group_next;
  logic emit;
  logic emit_sop;

  assign s1_chan = s1_sym_r.chan[CH_W-1:0];
  assign sym_bits = s1_sym_r.nbits;
  assign live = i_live[s1_chan];
  assign miss_limit = (live.fsync_misses == '0) ? RUN_W'(1) : live.fsync_misses;

  // Bit p of the window is followed by p newer bits of this symbol, so the
  // byte at position p ends at the symbol's bit sym_bits-1-p.
  assign window = (WINDOW_W'(s1_state_r.history) << sym_bits) | WINDOW_W'(s1_sym_r.bits);

  always_comb begin
    for (int p = 0; p < SYM_BITS_W; p++) begin
      pos_valid[p] = (p < 32'(sym_bits));
      pos_sync[p]  = pos_valid[p] && ((window[p+:8] == SYNC_BYTE) || (window[p+:8] == SYNC_BYTE_INV));
    end
  end

  // Byte completed by this symbol on the current alignment
  assign end_offset = 3'd7 - s1_state_r.bit_pos[2:0];
  assign end_in_sym = (NBITS_W'(end_offset) < sym_bits);
  assign end_pos = 3'(sym_bits - NBITS_W'(1) - NBITS_W'(end_offset));
  assign end_byte = window[{1'b0, end_pos}+:8];
  assign byte_index = s1_state_r.bit_pos[BIT_POS_W-1:3];
  assign bit_pos_sum = {1'b0, s1_state_r.bit_pos} + (BIT_POS_W + 1)'(sym_bits);

  always_comb begin
    found = 1'b0;
    found_pos = '0;
    for (int p = 0; p < SYM_BITS_W; p++) begin
      if (hunt_mask[p] && pos_sync[p]) begin
        found = 1'b1;
        found_pos = 3'(p);
      end
    end
    found_byte = window[{1'b0, found_pos}+:8];
  end

  assign check = (s1_state_r.state != SEARCH) && end_in_sym && (byte_index == '0);
  assign check_hit = (end_byte == SYNC_BYTE) || (end_byte == SYNC_BYTE_INV);
  assign check_inv = (end_byte == SYNC_BYTE_INV);
  assign group_next = s1_state_r.group + 3'd1;

  always_comb begin
    next_state = s1_state_r;
    next_state.history = window[HISTORY_W-1:0];
    hunt = 1'b0;
    hunt_mask = pos_valid;
    emit = 1'b0;
    emit_sop = 1'b0;

    if (bit_pos_sum >= (BIT_POS_W + 1)'(PKT_BITS)) begin
      next_state.bit_pos = BIT_POS_W'(bit_pos_sum - (BIT_POS_W + 1)'(PKT_BITS));
    end else begin
      next_state.bit_pos = BIT_POS_W'(bit_pos_sum);
    end

    if (s1_state_r.state == SEARCH) begin
      hunt = 1'b1;
    end else if (check) begin
      // Hit and miss counting
      if (s1_state_r.state == VERIFY) begin
        if (check_hit) begin
          next_state.run = s1_state_r.run + RUN_W'(1);
          if (next_state.run >= live.fsync_hits) begin
            next_state.state = LOCKED;
            next_state.run   = '0;
          end
        end else begin
          hunt = 1'b1;
        end
      end else begin
        if (check_hit) begin
          next_state.run = '0;
        end else begin
          next_state.run = s1_state_r.run + RUN_W'(1);
          if (next_state.run >= miss_limit) begin
            hunt = 1'b1;
          end
        end
      end

      // Group flywheel
      next_state.group = group_next;
      case (s1_state_r.group_state)
        GROUP_NONE: begin
          if (check_inv) begin
            next_state.group_state = GROUP_SET;
            next_state.group = '0;
          end
        end
        GROUP_SET: begin
          if (check_inv) begin
            next_state.group_state = (group_next == '0) ? GROUP_CONFIRMED : GROUP_SET;
            next_state.group = '0;
          end else if (group_next == '0) begin
            next_state.group_state = GROUP_NONE;
          end
        end
        default: ;
      endcase

      // Output opens at the first confirmed group start after lock
      if ((next_state.state == LOCKED) && (next_state.group_state == GROUP_CONFIRMED) &&
          (next_state.group == '0)) begin
        next_state.open = 1'b1;
      end
      emit = next_state.open && !hunt;
      emit_sop = 1'b1;
    end else if (end_in_sym) begin
      emit = s1_state_r.open;
    end

    // A failed check hunts on in the bits after the checked byte
    if (hunt) begin
      if (s1_state_r.state != SEARCH) begin
        hunt_mask = pos_valid & ((SYM_BITS_W'(1) << end_pos) - SYM_BITS_W'(1));
      end
      next_state.state = SEARCH;
      next_state.run = '0;
      next_state.group_state = GROUP_NONE;
      next_state.group = '0;
      next_state.open = 1'b0;
      emit = 1'b0;
      if (found) begin
        next_state.state   = (live.fsync_hits == '0) ? LOCKED : VERIFY;
        next_state.bit_pos = BIT_POS_W'(8 + 32'(found_pos));
        if (found_byte == SYNC_BYTE_INV) begin
          next_state.group_state = GROUP_SET;
        end
      end
    end
  end

  // CHANNEL STATE
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_chan
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_restart[c]) begin
        state_r[c] <= FRESH_STATE;
      end else if (s1_valid_r && (s1_chan == CH_W'(c))) begin
        state_r[c] <= next_state;
      end
    end

    assign o_lock[c] = (state_r[c].state == LOCKED);
  end

  // BYTE OUTPUT
  logic  byte_valid_r;
  byte_t byte_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      byte_valid_r <= 1'b0;
    end else begin
      byte_valid_r <= s1_valid_r && emit && !i_restart[s1_chan];
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r && emit) begin
      byte_r.chan  <= s1_sym_r.chan;
      byte_r.epoch <= s1_sym_r.epoch;
      byte_r.sop   <= emit_sop;
      byte_r.group <= next_state.group;
      byte_r.data  <= end_byte;
    end
  end

  assign o_byte_valid = byte_valid_r;
  assign o_byte = byte_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The state read in stage 1 must see the update of the channel's previous symbol
  a_chan_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r |-> !(i_sym_valid && (in_chan == s1_chan)))
  else $error("dh_fsync: symbol of channel %0d while its previous one is in stage 1", in_chan);

  a_nbits_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sym_valid |-> (i_sym.nbits >= NBITS_W'(4)) && (i_sym.nbits <= NBITS_W'(8)))
  else $error("dh_fsync: symbol of %0d bits", i_sym.nbits);

  a_chan_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sym_valid |-> (32'(i_sym.chan) < NUM_CHANNELS))
  else $error("dh_fsync: symbol for channel %0d beyond the build", i_sym.chan);

  a_open_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r && emit |-> next_state.state == LOCKED)
  else $error("dh_fsync: byte of channel %0d leaves without lock", s1_chan);

  a_one_byte_per_symbol :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_byte_valid |=> !o_byte_valid)
  else $error("dh_fsync: bytes in consecutive cycles");
`endif

endmodule
