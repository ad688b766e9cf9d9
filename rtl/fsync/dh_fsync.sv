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
  localparam int NBITS_W = SYM_NBITS_W;
  localparam int WINDOW_W = HISTORY_W + SYM_BITS_W;
  localparam int POS_W = $clog2(SYM_BITS_W);
  localparam int SYM_SPACING = 2 * BEAT_CYCLES;  // symbols of any channels, at least
  localparam int HOLD_CYCLES = BEAT_CYCLES;  // second byte of a symbol, behind the first
  localparam int HOLD_W = $clog2(HOLD_CYCLES);
  localparam int PICK_W = (1 << POS_W) + 7;  // window read at any position code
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
  logic [PICK_W-1:0] window_pick;
  logic [SYM_BITS_W-1:0] pos_valid;
  logic [SYM_BITS_W-1:0] pos_sync;
  logic [2:0] end_offset;
  logic end_in_sym;
  logic [POS_W-1:0] end_pos;
  logic [7:0] end_byte;
  logic second_in_sym;
  logic [POS_W-1:0] second_pos;
  logic [7:0] second_byte;
  logic [7:0] byte_index;
  logic [BIT_POS_W:0] bit_pos_sum;
  // The frame sync reads only the two hysteresis fields of the live settings
  // verilator lint_off UNUSEDSIGNAL
  live_t live;
  // verilator lint_on UNUSEDSIGNAL
  logic [RUN_W-1:0] miss_limit;

  chan_state_t next_state;
  logic check_first;
  logic check_second;
  logic check;
  logic [POS_W-1:0] check_pos;
  logic [7:0] check_byte;
  logic check_hit;
  logic check_inv;
  logic hunt;
  logic [SYM_BITS_W-1:0] hunt_mask;
  logic found;
  logic [POS_W-1:0] found_pos;
  logic [7:0] found_byte;
  logic [2:0] group_next;
  logic emit;
  logic emit_sop;
  logic emit_second;
  logic [2:0] first_group;

  assign s1_chan = s1_sym_r.chan[CH_W-1:0];
  assign sym_bits = s1_sym_r.nbits;
  assign live = i_live[s1_chan];
  assign miss_limit = (live.fsync_misses == '0) ? RUN_W'(1) : live.fsync_misses;

  // Bit p of the window is followed by p newer bits of this symbol, so the
  // byte at position p ends at the symbol's bit sym_bits-1-p.
  assign window = (WINDOW_W'(s1_state_r.history) << sym_bits) | WINDOW_W'(s1_sym_r.bits);
  assign window_pick = PICK_W'(window);

  always_comb begin
    for (int p = 0; p < SYM_BITS_W; p++) begin
      pos_valid[p] = (p < 32'(sym_bits));
      pos_sync[p]  = pos_valid[p] && ((window[p+:8] == SYNC_BYTE) || (window[p+:8] == SYNC_BYTE_INV));
    end
  end

  // Bytes completed by this symbol on the current alignment. A symbol of
  // more than eight bits can end a second byte, eight bits after the first.
  assign end_offset = 3'd7 - s1_state_r.bit_pos[2:0];
  assign end_in_sym = (NBITS_W'(end_offset) < sym_bits);
  assign end_pos = POS_W'(sym_bits - NBITS_W'(1) - NBITS_W'(end_offset));
  assign end_byte = window_pick[{1'b0, end_pos}+:8];
  assign second_in_sym = end_in_sym && (end_pos >= POS_W'(8));
  assign second_pos = end_pos - POS_W'(8);
  assign second_byte = window_pick[{1'b0, second_pos}+:8];
  assign byte_index = s1_state_r.bit_pos[BIT_POS_W-1:3];
  assign bit_pos_sum = {1'b0, s1_state_r.bit_pos} + (BIT_POS_W + 1)'(sym_bits);

  always_comb begin
    found = 1'b0;
    found_pos = '0;
    for (int p = 0; p < SYM_BITS_W; p++) begin
      if (hunt_mask[p] && pos_sync[p]) begin
        found = 1'b1;
        found_pos = POS_W'(p);
      end
    end
    found_byte = window_pick[{1'b0, found_pos}+:8];
  end

  // At most one of the two bytes is a packet's first byte
  assign check_first = (s1_state_r.state != SEARCH) && end_in_sym && (byte_index == '0);
  assign check_second = (s1_state_r.state != SEARCH) && second_in_sym &&
      (byte_index == 8'(PKT_BYTES - 1));
  assign check = check_first || check_second;
  assign check_pos = check_second ? second_pos : end_pos;
  assign check_byte = check_second ? second_byte : end_byte;
  assign check_hit = (check_byte == SYNC_BYTE) || (check_byte == SYNC_BYTE_INV);
  assign check_inv = (check_byte == SYNC_BYTE_INV);
  assign group_next = s1_state_r.group + 3'd1;

  always_comb begin
    next_state = s1_state_r;
    next_state.history = window[HISTORY_W-1:0];
    hunt = 1'b0;
    hunt_mask = pos_valid;
    emit = 1'b0;
    emit_sop = 1'b0;
    emit_second = 1'b0;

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

      // The byte ahead of a checked second byte ends the previous packet
      if (check_second) begin
        emit = s1_state_r.open;
        emit_second = next_state.open && !hunt;
      end else begin
        emit = next_state.open && !hunt;
        emit_sop = 1'b1;
        emit_second = second_in_sym && next_state.open && !hunt;
      end
    end else if (end_in_sym) begin
      emit = s1_state_r.open;
      emit_second = second_in_sym && s1_state_r.open;
    end

    // A failed check hunts on in the bits after the checked byte
    if (hunt) begin
      if (s1_state_r.state != SEARCH) begin
        hunt_mask = pos_valid & ((SYM_BITS_W'(1) << check_pos) - SYM_BITS_W'(1));
      end
      next_state.state = SEARCH;
      next_state.run = '0;
      next_state.group_state = GROUP_NONE;
      next_state.group = '0;
      next_state.open = 1'b0;
      if (!check_second) begin
        emit = 1'b0;
      end
      emit_second = 1'b0;
      if (found) begin
        next_state.state   = (live.fsync_hits == '0) ? LOCKED : VERIFY;
        next_state.bit_pos = BIT_POS_W'(8 + 32'(found_pos));
        if (found_byte == SYNC_BYTE_INV) begin
          next_state.group_state = GROUP_SET;
        end
      end
    end
  end

  assign first_group = check_second ? s1_state_r.group : next_state.group;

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
  // The first byte of a symbol leaves at once. A second one is held for one
  // beat, and the next symbol comes two beats after this one at the
  // earliest, so its bytes never meet the held byte.
  logic               byte_valid_r;
  byte_t              byte_r;
  logic               emit_first_out;
  logic               emit_second_out;
  logic               hold_valid_r;
  byte_t              hold_r;
  logic  [HOLD_W-1:0] hold_wait_r;
  logic               hold_drop;
  logic               hold_release;
  byte_t              first_out;
  byte_t              second_out;

  assign emit_first_out = s1_valid_r && emit && !i_restart[s1_chan];
  assign emit_second_out = s1_valid_r && emit_second && !i_restart[s1_chan];

  assign first_out = '{
          chan: s1_sym_r.chan,
          epoch: s1_sym_r.epoch,
          sop: emit_sop,
          group: first_group,
          data: end_byte
      };
  assign second_out = '{
          chan: s1_sym_r.chan,
          epoch: s1_sym_r.epoch,
          sop: check_second,
          group: next_state.group,
          data: second_byte
      };

  assign hold_drop = i_restart[hold_r.chan[CH_W-1:0]];
  assign hold_release = hold_valid_r && (hold_wait_r == '0) && !hold_drop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      byte_valid_r <= 1'b0;
      hold_valid_r <= 1'b0;
      hold_wait_r  <= '0;
    end else begin
      byte_valid_r <= emit_first_out || emit_second_out || hold_release;
      if (emit_first_out && emit_second_out) begin
        hold_valid_r <= 1'b1;
        hold_wait_r  <= HOLD_W'(HOLD_CYCLES - 1);
      end else if (hold_valid_r) begin
        hold_valid_r <= (hold_wait_r != '0) && !hold_drop;
        hold_wait_r  <= hold_wait_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (emit_first_out) begin
      byte_r <= first_out;
    end else if (emit_second_out) begin
      byte_r <= second_out;
    end else if (hold_release) begin
      byte_r <= hold_r;
    end
    if (emit_first_out && emit_second_out) begin
      hold_r <= second_out;
    end
  end

  assign o_byte_valid = byte_valid_r;
  assign o_byte = byte_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Cycles since the last symbol, for the spacing rule of the input
  logic [$clog2(SYM_SPACING)-1:0] sym_gap_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sym_gap_r <= '1;
    end else if (i_sym_valid) begin
      sym_gap_r <= '0;
    end else if (sym_gap_r != '1) begin
      sym_gap_r <= sym_gap_r + 1'b1;
    end
  end

  // The state read in stage 1 must see the update of the channel's previous symbol
  a_chan_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r |-> !(i_sym_valid && (in_chan == s1_chan)))
  else $error("dh_fsync: symbol of channel %0d while its previous one is in stage 1", in_chan);

  a_sym_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sym_valid |-> 32'(sym_gap_r) >= SYM_SPACING - 1)
  else $error("dh_fsync: symbol %0d cycles after the previous one", sym_gap_r + 1);

  a_nbits_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sym_valid |-> (i_sym.nbits >= NBITS_W'(4)) && (i_sym.nbits <= NBITS_W'(SYM_BITS_W)))
  else $error("dh_fsync: symbol of %0d bits", i_sym.nbits);

  a_chan_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sym_valid |-> (32'(i_sym.chan) < NUM_CHANNELS))
  else $error("dh_fsync: symbol for channel %0d beyond the build", i_sym.chan);

  // The last byte of a packet leaves ahead of a failed check in the same symbol
  a_open_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r && emit |-> (check_second ? s1_state_r.state : next_state.state) == LOCKED)
  else $error("dh_fsync: byte of channel %0d leaves without lock", s1_chan);

  a_second_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r && emit_second |-> next_state.state == LOCKED)
  else $error("dh_fsync: second byte of channel %0d leaves without lock", s1_chan);

  a_second_needs_wide_symbol :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r && second_in_sym |-> sym_bits > NBITS_W'(8))
  else $error("dh_fsync: second byte in a symbol of %0d bits", sym_bits);

  a_one_check_per_symbol :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r |-> !(check_first && check_second))
  else $error("dh_fsync: two sync byte checks in one symbol");

  // A held byte is never overwritten, and no later byte overtakes it
  a_hold_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hold_valid_r |-> !(s1_valid_r && (emit || emit_second)))
  else $error("dh_fsync: byte of channel %0d while a second byte is held", s1_chan);

  a_bytes_spaced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_byte_valid |=> !o_byte_valid ##1 !o_byte_valid)
  else $error("dh_fsync: bytes less than %0d cycles apart", BEAT_CYCLES);
`endif

endmodule
