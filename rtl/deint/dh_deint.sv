// Convolutional deinterleaver (I = 12, M = 17) with the byte cells of every channel in one single-port RAM.
module dh_deint
  import dh_pkg::*;
#(
    parameter int NUM_CHANNELS = 8,
    localparam int CH_W = $clog2(NUM_CHANNELS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [NUM_CHANNELS-1:0] i_restart,
    input logic [NUM_CHANNELS-1:0] i_lock,

    input logic  i_byte_valid,
    input byte_t i_byte,

    output logic  o_byte_valid,
    output byte_t o_byte,

    // PACKETS LOST AT A LOSS OF FRAME LOCK
    output logic        o_lost_valid,
    output chan_t       o_lost_chan,
    output logic  [3:0] o_lost_count
);

  // GEOMETRY
  localparam int BRANCHES = 12;
  localparam int UNIT_CELLS = 17;
  localparam int CHAN_CELLS = UNIT_CELLS * BRANCHES * (BRANCHES - 1) / 2;  // 1,122
  localparam int CHAN_WORDS = (CHAN_CELLS + 3) / 4;  // 281
  localparam int RAM_WORDS = NUM_CHANNELS * CHAN_WORDS;
  localparam int ADDR_W = $clog2(RAM_WORDS);
  localparam int CELL_W = $clog2(CHAN_CELLS);
  localparam int PTR_W = $clog2(UNIT_CELLS * (BRANCHES - 1));
  localparam int BRANCH_W = $clog2(BRANCHES);
  localparam int PRIME_PKTS = BRANCHES - 1;  // packets written before the first one leaves
  localparam int PRIME_W = $clog2(PRIME_PKTS + 1);
  localparam int GROUP_SHIFT = GROUP_PKTS - (PRIME_PKTS % GROUP_PKTS);

  // Branch j holds (11 - j) x 17 cells from cell_index base(j) on
  function automatic logic [PTR_W-1:0] branch_last(logic [BRANCH_W-1:0] branch);
    return PTR_W'((BRANCHES - 1 - 32'(branch)) * UNIT_CELLS - 1);
  endfunction

  function automatic logic [CELL_W-1:0] branch_base(logic [BRANCH_W-1:0] branch);
    int base;
    base = 0;
    for (int j = 0; j < BRANCHES; j++) begin
      if (j < 32'(branch)) begin
        base += (BRANCHES - 1 - j) * UNIT_CELLS;
      end
    end
    return CELL_W'(base);
  endfunction

  // PER-CHANNEL STATE
  logic [BRANCH_W-1:0] branch_r[NUM_CHANNELS];
  logic [PTR_W-1:0] ptr_r[NUM_CHANNELS][BRANCHES-1];
  logic [PRIME_W-1:0] prime_count_r[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] primed_r;
  epoch_t epoch_r[NUM_CHANNELS];

  // STAGE 0: COMMUTATOR
  logic [CH_W-1:0] in_chan;
  logic fresh;
  logic [BRANCH_W-1:0] branch;
  logic [PTR_W-1:0] ptr;
  logic last_branch;
  logic [PRIME_W-1:0] prime_count;
  logic prime_done;
  logic prime_last;

  assign in_chan = i_byte.chan[CH_W-1:0];
  assign fresh = i_restart[in_chan] || !i_lock[in_chan] || (epoch_r[in_chan] != i_byte.epoch);
  assign branch = i_byte.sop ? '0 : branch_r[in_chan];
  assign last_branch = (branch == BRANCH_W'(BRANCHES - 1));

  always_comb begin
    ptr = '0;
    for (int j = 0; j < BRANCHES - 1; j++) begin
      if (branch == BRANCH_W'(j)) begin
        ptr = ptr_r[in_chan][j];
      end
    end
  end
  assign prime_count = fresh ? '0 : prime_count_r[in_chan];
  assign prime_done  = fresh ? 1'b0 : primed_r[in_chan];
  assign prime_last  = i_byte.sop && !prime_done && (prime_count == PRIME_W'(PRIME_PKTS));

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_chan
    logic take;
    assign take = i_byte_valid && (in_chan == CH_W'(c));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        branch_r[c] <= '0;
        prime_count_r[c] <= '0;
        primed_r[c] <= 1'b0;
        epoch_r[c] <= '0;
      end else if (i_restart[c] || !i_lock[c]) begin
        prime_count_r[c] <= '0;
        primed_r[c] <= 1'b0;
      end else if (take) begin
        epoch_r[c] <= i_byte.epoch;
        branch_r[c] <= last_branch ? '0 : branch + BRANCH_W'(1);
        primed_r[c] <= prime_done || prime_last;
        prime_count_r[c] <= prime_count + PRIME_W'(i_byte.sop && !prime_done && !prime_last);
      end
    end

    always_ff @(posedge i_clk) begin
      for (int j = 0; j < BRANCHES - 1; j++) begin
        if (!i_rst_n || i_restart[c]) begin
          ptr_r[c][j] <= '0;
        end else if (take && (branch == BRANCH_W'(j))) begin
          ptr_r[c][j] <= (ptr == branch_last(branch)) ? '0 : ptr + PTR_W'(1);
        end
      end
    end
  end

  // STAGE 1: CELL READ
  logic s1_valid_r;
  logic s1_bypass_r;
  logic s1_emit_r;
  byte_t s1_byte_r;
  logic [ADDR_W-1:0] s1_addr_r;
  logic [1:0] s1_lane_r;
  logic [CELL_W-1:0] cell_index;
  logic [ADDR_W-1:0] chan_base;

  assign cell_index = branch_base(branch) + CELL_W'(ptr);
  assign chan_base  = ADDR_W'(32'(in_chan) * CHAN_WORDS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_byte_valid && !i_restart[in_chan] && i_lock[in_chan];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_byte_valid) begin
      s1_byte_r   <= i_byte;
      s1_bypass_r <= last_branch;
      s1_emit_r   <= prime_done || prime_last;
      s1_addr_r   <= chan_base + ADDR_W'(cell_index[CELL_W-1:2]);
      s1_lane_r   <= cell_index[1:0];
    end
  end

  // STAGE 2: READ DATA
  logic s2_valid_r;
  logic s2_bypass_r;
  logic s2_emit_r;
  byte_t s2_byte_r;
  logic [ADDR_W-1:0] s2_addr_r;
  logic [1:0] s2_lane_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_bypass_r <= s1_bypass_r;
      s2_emit_r   <= s1_emit_r;
      s2_byte_r   <= s1_byte_r;
      s2_addr_r   <= s1_addr_r;
      s2_lane_r   <= s1_lane_r;
    end
  end

  // STAGE 3: CELL WRITE AND OUTPUT
  logic [31:0] rdata;
  logic [31:0] merged;
  byte_t out_byte;
  logic s3_write_r;
  logic [ADDR_W-1:0] s3_addr_r;
  logic [31:0] s3_wdata_r;
  logic byte_valid_r;
  byte_t byte_r;

  always_comb begin
    merged = rdata;
    merged[8*s2_lane_r+:8] = s2_byte_r.data;
    out_byte = s2_byte_r;
    out_byte.data = s2_bypass_r ? s2_byte_r.data : rdata[8*s2_lane_r+:8];
    out_byte.group = s2_byte_r.group + 3'(GROUP_SHIFT);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_write_r   <= 1'b0;
      byte_valid_r <= 1'b0;
    end else begin
      s3_write_r   <= s2_valid_r && !s2_bypass_r;
      byte_valid_r <= s2_valid_r && s2_emit_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      s3_addr_r  <= s2_addr_r;
      s3_wdata_r <= merged;
      byte_r     <= out_byte;
    end
  end

  assign o_byte_valid = byte_valid_r;
  assign o_byte = byte_r;

  logic ram_ce;
  logic ram_we;
  logic [ADDR_W-1:0] ram_addr;

  assign ram_ce   = (s1_valid_r && !s1_bypass_r) || s3_write_r;
  assign ram_we   = s3_write_r;
  assign ram_addr = s3_write_r ? s3_addr_r : s1_addr_r;

  dh_ram_sp #(
      .DEPTH(RAM_WORDS),
      .WIDTH(32),
      .MACRO("fakeram7_256x32")
  ) u_cells (
      .i_clk  (i_clk),
      .i_ce   (ram_ce),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(s3_wdata_r),
      .o_rdata(rdata)
  );

  // LOST PACKETS
  // At a fall of frame lock the packets whose sync byte entered but has not
  // left are discarded with the cells: all PRIME_PKTS of them once primed, or
  // those written so far while priming. A restart discards them uncounted.
  logic [NUM_CHANNELS-1:0] lock_prev_r;
  logic [NUM_CHANNELS-1:0] lost_pending_r;
  logic [3:0] lost_count_r[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] lost_fall;
  logic [NUM_CHANNELS-1:0] lost_grant;
  logic lost_valid_r;
  chan_t lost_chan_r;
  logic [3:0] lost_value_r;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_lost
    assign lost_fall[c] = lock_prev_r[c] && !i_lock[c] && !i_restart[c] &&
        (primed_r[c] || (prime_count_r[c] != '0));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        lock_prev_r[c] <= 1'b0;
        lost_pending_r[c] <= 1'b0;
        lost_count_r[c] <= '0;
      end else begin
        lock_prev_r[c] <= i_lock[c] && !i_restart[c];
        if (i_restart[c]) begin
          lost_pending_r[c] <= 1'b0;
        end else if (lost_fall[c]) begin
          lost_pending_r[c] <= 1'b1;
          lost_count_r[c]   <= primed_r[c] ? 4'(PRIME_PKTS) : 4'(prime_count_r[c]);
        end else if (lost_grant[c]) begin
          lost_pending_r[c] <= 1'b0;
        end
      end
    end
  end

  // One report per cycle, lowest channel first
  always_comb begin
    lost_grant = '0;
    for (int c = NUM_CHANNELS - 1; c >= 0; c--) begin
      if (lost_pending_r[c]) begin
        lost_grant = '0;
        lost_grant[c] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lost_valid_r <= 1'b0;
      lost_chan_r  <= '0;
      lost_value_r <= '0;
    end else begin
      lost_valid_r <= |lost_grant;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (lost_grant[c]) begin
          lost_chan_r  <= chan_t'(c);
          lost_value_r <= lost_count_r[c];
        end
      end
    end
  end

  assign o_lost_valid = lost_valid_r;
  assign o_lost_chan  = lost_chan_r;
  assign o_lost_count = lost_value_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // One read and one write per byte leave the port free for the next byte three cycles on
  a_byte_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_byte_valid |=> !i_byte_valid [* 2])
  else $error("dh_deint: input bytes closer than 3 cycles");

  a_port_conflict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(s1_valid_r && !s1_bypass_r && s3_write_r))
  else $error("dh_deint: cell read and write in one cycle");

  a_sop_on_branch_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_byte_valid && i_byte.sop && !fresh && primed_r[in_chan] |-> branch_r[in_chan] == '0)
  else $error("dh_deint: sync byte of channel %0d off branch 0", in_chan);

  a_lost_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(lost_grant))
  else $error("dh_deint: two loss reports in one cycle");

  a_lost_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lost_valid |-> o_lost_count != '0)
  else $error("dh_deint: loss report of zero packets");

  a_chan_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_byte_valid |-> (32'(i_byte.chan) < NUM_CHANNELS))
  else $error("dh_deint: byte for channel %0d beyond the build", i_byte.chan);
`endif


endmodule
