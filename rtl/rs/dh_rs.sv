// Shared RS(204,188) decoder that reports corrections as byte positions and masks.
module dh_rs
  import dh_pkg::pkt_desc_t;
  import dh_rs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // RECEIVED PACKETS
    input  logic            i_in_valid,
    output logic            o_in_ready,
    input  logic      [7:0] i_in_data,
    input  logic            i_in_sop,
    input  pkt_desc_t       i_in_desc,

    // CORRECTIONS
    output logic            o_fix_valid,
    input  logic            i_fix_ready,
    output pkt_desc_t       o_fix_desc,
    output logic      [7:0] o_fix_pos,
    output logic      [7:0] o_fix_mask,

    // PACKET DONE
    output logic            o_done_valid,
    output pkt_desc_t       o_done_desc,
    output logic            o_done_fail,
    output logic      [3:0] o_done_bytes,
    output logic      [6:0] o_done_bits
);

  // SYNDROMES
  logic                      syn_valid;
  logic                      syn_ready;
  gf_t       [RS_PARITY-1:0] syn;
  pkt_desc_t                 syn_desc;

  // KEY EQUATION
  logic                      key_valid;
  logic                      key_ready;
  gf_t       [       RS_T:0] locator;
  gf_t       [     RS_T-1:0] evaluator;
  logic      [ DEGREE_W-1:0] degree;
  pkt_desc_t                 key_desc;

  // SEARCH TO BANKS
  logic      [          1:0] bank_free;
  logic                      open_valid;
  logic                      open_bank;
  pkt_desc_t                 open_desc;
  logic                      root_valid;
  logic                      root_bank;
  logic      [  INDEX_W-1:0] root_index;
  logic      [    POS_W-1:0] root_pos;
  gf_t                       root_mask;
  logic                      close_valid;
  logic                      close_bank;
  logic                      close_fail;
  logic      [  BYTES_W-1:0] close_bytes;
  logic      [   BITS_W-1:0] close_bits;

  dh_rs_syndrome u_syndrome (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_in_valid),
      .o_in_ready (o_in_ready),
      .i_in_data  (i_in_data),
      .i_in_sop   (i_in_sop),
      .i_in_desc  (i_in_desc),
      .o_syn_valid(syn_valid),
      .i_syn_ready(syn_ready),
      .o_syn      (syn),
      .o_syn_desc (syn_desc)
  );

  dh_rs_keyeq u_keyeq (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_syn_valid(syn_valid),
      .o_syn_ready(syn_ready),
      .i_syn      (syn),
      .i_syn_desc (syn_desc),
      .o_key_valid(key_valid),
      .i_key_ready(key_ready),
      .o_locator  (locator),
      .o_evaluator(evaluator),
      .o_degree   (degree),
      .o_key_desc (key_desc)
  );

  dh_rs_chien u_chien (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_key_valid  (key_valid),
      .o_key_ready  (key_ready),
      .i_locator    (locator),
      .i_evaluator  (evaluator),
      .i_degree     (degree),
      .i_key_desc   (key_desc),
      .i_bank_free  (bank_free),
      .o_open_valid (open_valid),
      .o_open_bank  (open_bank),
      .o_open_desc  (open_desc),
      .o_root_valid (root_valid),
      .o_root_bank  (root_bank),
      .o_root_index (root_index),
      .o_root_pos   (root_pos),
      .o_root_mask  (root_mask),
      .o_close_valid(close_valid),
      .o_close_bank (close_bank),
      .o_close_fail (close_fail),
      .o_close_bytes(close_bytes),
      .o_close_bits (close_bits)
  );

  dh_rs_out u_out (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .o_bank_free  (bank_free),
      .i_open_valid (open_valid),
      .i_open_bank  (open_bank),
      .i_open_desc  (open_desc),
      .i_root_valid (root_valid),
      .i_root_bank  (root_bank),
      .i_root_index (root_index),
      .i_root_pos   (root_pos),
      .i_root_mask  (root_mask),
      .i_close_valid(close_valid),
      .i_close_bank (close_bank),
      .i_close_fail (close_fail),
      .i_close_bytes(close_bytes),
      .i_close_bits (close_bits),
      .o_fix_valid  (o_fix_valid),
      .i_fix_ready  (i_fix_ready),
      .o_fix_desc   (o_fix_desc),
      .o_fix_pos    (o_fix_pos),
      .o_fix_mask   (o_fix_mask),
      .o_done_valid (o_done_valid),
      .o_done_desc  (o_done_desc),
      .o_done_fail  (o_done_fail),
      .o_done_bytes (o_done_bytes),
      .o_done_bits  (o_done_bits)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // One packet accumulating or waiting, one in the key equation and one in
  // each fix bank is the most the decoder can hold.
  localparam int MAX_PACKETS = 4;

  logic [2:0] packets_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      packets_r <= '0;
    end else begin
      packets_r <= packets_r + 3'(i_in_valid && o_in_ready && i_in_sop) - 3'(o_done_valid);
    end
  end

  a_occupancy :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) packets_r <= 3'(MAX_PACKETS))
  else $error("more than %0d packets in the decoder", MAX_PACKETS);

  a_done_has_packet :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) o_done_valid |-> (packets_r != '0));

  a_in_ready_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_in_ready && !o_fix_valid && !o_done_valid);
`endif

endmodule
