// Table-driven demapper with differential decoding of the two MSBs.
module dh_demap
  import dh_pkg::*;
#(
    parameter int NUM_CHANNELS = 8,
    localparam int CH_W = $clog2(NUM_CHANNELS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic  [NUM_CHANNELS-1:0] i_restart,
    input mode_t [NUM_CHANNELS-1:0] i_mode,

    // DECISIONS IN, SYMBOLS OUT
    input  logic i_dec_valid,
    // Every decision is mapped, held or not
    /* verilator lint_off UNUSEDSIGNAL */
    input  dec_t i_dec,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic o_sym_valid,
    output sym_t o_sym,

    // MAP TABLE PORT
    input  logic                        i_map_req,
    input  logic                        i_map_we,
    input  map_addr_t                   i_map_addr,
    input  logic      [MAP_ENTRY_W-1:0] i_map_wdata,
    output logic                        o_map_ack,
    output logic      [MAP_ENTRY_W-1:0] o_map_rdata
);

  // The rail width comes from dec_t, so wider decision rails need no change here.
  localparam int LEVEL_W = $bits(i_dec.re);
  localparam int AXIS_INDEX_W = MAP_INDEX_W / 2;  // a or b of a 1024-QAM point
  localparam int INNER_W = 3;  // a or b of the inner 8 x 8 points that every order uses
  localparam int MAP_DEPTH = NUM_CHANNELS << MAP_INDEX_W;
  localparam int MAP_AW = CH_W + MAP_INDEX_W;

  // ROTATION INTO THE FIRST QUADRANT
  logic        [             1:0] quadrant;
  logic signed [     LEVEL_W-1:0] first_x;
  logic signed [     LEVEL_W-1:0] first_y;
  logic        [AXIS_INDEX_W-1:0] level_a;
  logic        [AXIS_INDEX_W-1:0] level_b;
  logic        [ MAP_INDEX_W-1:0] entry;

  always_comb begin
    unique case ({
      i_dec.re[LEVEL_W-1], i_dec.im[LEVEL_W-1]
    })
      2'b00: begin
        quadrant = 2'd0;
        first_x  = i_dec.re;
        first_y  = i_dec.im;
      end
      2'b10: begin
        quadrant = 2'd1;
        first_x  = i_dec.im;
        first_y  = -i_dec.re;
      end
      2'b11: begin
        quadrant = 2'd2;
        first_x  = -i_dec.re;
        first_y  = -i_dec.im;
      end
      default: begin
        quadrant = 2'd3;
        first_x  = -i_dec.im;
        first_y  = i_dec.re;
      end
    endcase
  end

  // Odd levels 2a + 1 and 2b + 1.
  assign level_a = AXIS_INDEX_W'(first_x[LEVEL_W-2:1]);
  assign level_b = AXIS_INDEX_W'(first_y[LEVEL_W-2:1]);

  // The inner 8 x 8 points, which hold every point of the lower orders,
  // take entries 0 to 63 at 8b + a, so the index needs no order. The top
  // bits of a and b pick one of four such tiles at 1024-QAM.
  assign entry = {
    level_b[AXIS_INDEX_W-1:INNER_W],
    level_a[AXIS_INDEX_W-1:INNER_W],
    level_b[INNER_W-1:0],
    level_a[INNER_W-1:0]
  };

  // TABLE RAM
  // A decision always takes the RAM in its own cycle. APB gets the cycles in
  // between, so it waits at most one cycle.
  logic                   ram_ce;
  logic                   ram_we;
  logic [     MAP_AW-1:0] ram_addr;
  logic [MAP_ENTRY_W-1:0] ram_wdata;
  logic [MAP_ENTRY_W-1:0] ram_rdata;
  logic                   apb_issue;
  logic                   apb_busy_r;

  assign apb_issue = i_map_req && !apb_busy_r && !i_dec_valid;
  assign ram_ce = i_dec_valid || apb_issue;
  assign ram_we = apb_issue && i_map_we;
  assign ram_addr  = i_dec_valid ? {i_dec.chan[CH_W-1:0], entry} :
      {i_map_addr[CH_W+MAP_INDEX_W-1:MAP_INDEX_W], i_map_addr[MAP_INDEX_W-1:0]};
  assign ram_wdata = i_map_wdata;

  dh_ram_sp #(
      .DEPTH(MAP_DEPTH),
      .WIDTH(MAP_ENTRY_W),
      .MACRO("fakeram_512x8")
  ) u_map (
      .i_clk  (i_clk),
      .i_ce   (ram_ce),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      apb_busy_r <= 1'b0;
    end else begin
      apb_busy_r <= apb_issue;
    end
  end

  assign o_map_ack   = apb_busy_r;
  assign o_map_rdata = ram_rdata;

  // LOOKUP STAGE
  logic                     look_valid_r;
  chan_t                    look_chan_r;
  epoch_t                   look_epoch_r;
  logic   [            1:0] look_quadrant_r;
  logic   [SYM_NBITS_W-1:0] look_nbits_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      look_valid_r <= 1'b0;
    end else begin
      look_valid_r <= i_dec_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_dec_valid) begin
      look_chan_r     <= i_dec.chan;
      look_epoch_r    <= i_dec.epoch;
      look_quadrant_r <= quadrant;
      look_nbits_r    <= qam_bits(i_mode[i_dec.chan[CH_W-1:0]].order);
    end
  end

  // DIFFERENTIAL MSBS
  logic   [NUM_CHANNELS-1:0][1:0] prev_quadrant_r;
  epoch_t [NUM_CHANNELS-1:0]      prev_epoch_r;
  logic   [        CH_W-1:0]      look_index;
  logic   [             1:0]      reference;
  logic   [             1:0]      rotation;
  logic   [             1:0]      msbs;

  assign look_index = look_chan_r[CH_W-1:0];
  assign reference = (look_epoch_r == prev_epoch_r[look_index]) ? prev_quadrant_r[look_index] :
      2'd0;
  assign rotation = look_quadrant_r - reference;

  // Rotations 0, 1, 2, 3 carry the MSB pairs 00, 10, 11, 01.
  assign msbs = {rotation[1] ^ rotation[0], rotation[1]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prev_quadrant_r <= '0;
      prev_epoch_r    <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (i_restart[c]) begin
          prev_quadrant_r[c] <= 2'd0;
        end else if (look_valid_r && look_index == CH_W'(c)) begin
          prev_quadrant_r[c] <= look_quadrant_r;
          prev_epoch_r[c]    <= look_epoch_r;
        end
      end
    end
  end

  // SYMBOL ASSEMBLY
  logic [SYM_NBITS_W-1:0] low_count;
  logic [ SYM_BITS_W-1:0] low_mask;
  logic [ SYM_BITS_W-1:0] symbol_bits;

  assign low_count = look_nbits_r - SYM_NBITS_W'(2);
  assign low_mask = SYM_BITS_W'(((SYM_BITS_W + 1)'(1) << low_count) - (SYM_BITS_W + 1)'(1));
  assign symbol_bits = (SYM_BITS_W'(msbs) << low_count) | (SYM_BITS_W'(ram_rdata) & low_mask);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_sym_valid <= 1'b0;
    end else begin
      o_sym_valid <= look_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (look_valid_r) begin
      o_sym.chan  <= look_chan_r;
      o_sym.epoch <= look_epoch_r;
      o_sym.nbits <= look_nbits_r;
      o_sym.bits  <= symbol_bits;
    end
  end

  // ASSERTIONS
  // Only the order of the mode is used here, and the high address bits are
  // spare below eight channels.
  logic unused_inputs;
  assign unused_inputs = ^{i_dec.slicer_in, i_dec.chan, i_map_addr, i_mode};

`ifndef SYNTHESIS
  a_dec_spaced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dec_valid |=> !i_dec_valid);

  a_dec_chan_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dec_valid |-> 4'(i_dec.chan) < 4'(NUM_CHANNELS));

  a_dec_levels_odd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dec_valid |-> i_dec.re[0] && i_dec.im[0]);

  a_rotated_into_first_quadrant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dec_valid |-> first_x > 0 && first_y > 0 && first_x[0] && first_y[0]);

  // The orders below 1024-QAM keep to the inner 64 entries of their table
  a_inner_entries :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dec_valid && (i_mode[i_dec.chan[CH_W-1:0]].order != QAM1024) |->
      entry < MAP_INDEX_W'(64));

  a_sym_nbits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sym_valid |-> (o_sym.nbits >= SYM_NBITS_W'(4)) && (o_sym.nbits <= SYM_NBITS_W'(SYM_BITS_W)));

  a_map_chan_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_map_req |-> 4'(i_map_addr[CHAN_W+MAP_INDEX_W-1:MAP_INDEX_W]) < 4'(NUM_CHANNELS));

  a_map_ack_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_map_ack |=> !o_map_ack);

  a_map_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_map_req && !apb_busy_r |-> ##[1:2] o_map_ack);
`endif

endmodule
