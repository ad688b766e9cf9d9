// Fix banks of two packets and the correction and done outputs.
module dh_rs_out
  import dh_pkg::pkt_desc_t;
  import dh_rs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // FROM THE SEARCH
    output logic      [        1:0] o_bank_free,
    input  logic                    i_open_valid,
    input  logic                    i_open_bank,
    input  pkt_desc_t               i_open_desc,
    input  logic                    i_root_valid,
    input  logic                    i_root_bank,
    input  logic      [INDEX_W-1:0] i_root_index,
    input  logic      [  POS_W-1:0] i_root_pos,
    input  gf_t                     i_root_mask,
    input  logic                    i_close_valid,
    input  logic                    i_close_bank,
    input  logic                    i_close_fail,
    input  logic      [BYTES_W-1:0] i_close_bytes,
    input  logic      [ BITS_W-1:0] i_close_bits,

    // CORRECTIONS
    output logic                  o_fix_valid,
    input  logic                  i_fix_ready,
    output pkt_desc_t             o_fix_desc,
    output logic      [POS_W-1:0] o_fix_pos,
    output gf_t                   o_fix_mask,

    // PACKET DONE
    output logic                    o_done_valid,
    output pkt_desc_t               o_done_desc,
    output logic                    o_done_fail,
    output logic      [BYTES_W-1:0] o_done_bytes,
    output logic      [ BITS_W-1:0] o_done_bits
);

  // BANKS
  logic      [        1:0]                         busy_r;  // opened by the search, until its done
  logic      [        1:0]                         full_r;  // closed by the search, until its done
  pkt_desc_t [        1:0]                         desc_r;
  logic      [        1:0]                         fail_r;
  logic      [        1:0][BYTES_W-1:0]            bytes_r;
  logic      [        1:0][ BITS_W-1:0]            bits_r;
  logic      [        1:0][   RS_T-1:0][POS_W-1:0] pos_r;
  gf_t       [        1:0][   RS_T-1:0]            mask_r;

  // DRAIN
  logic                                            read_bank_r;
  logic      [BYTES_W-1:0]                         index_r;
  logic                                            more;
  logic                                            advance;
  logic                                            finish;
  logic                                            fix_valid_r;
  pkt_desc_t                                       fix_desc_r;
  logic      [  POS_W-1:0]                         fix_pos_r;
  gf_t                                             fix_mask_r;
  logic                                            done_valid_r;
  pkt_desc_t                                       done_desc_r;
  logic                                            done_fail_r;
  logic      [BYTES_W-1:0]                         done_bytes_r;
  logic      [ BITS_W-1:0]                         done_bits_r;

  assign o_bank_free = ~busy_r;

  // A failed bank holds zero bytes, so it goes straight to its done.
  assign more    = full_r[read_bank_r] && (index_r < bytes_r[read_bank_r]);
  assign advance = !fix_valid_r || i_fix_ready;
  assign finish  = full_r[read_bank_r] && !more && advance;

  // BANK STATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r       <= '0;
      full_r       <= '0;
      read_bank_r  <= 1'b0;
      index_r      <= '0;
      fix_valid_r  <= 1'b0;
      done_valid_r <= 1'b0;
    end else begin
      if (i_open_valid) begin
        busy_r[i_open_bank] <= 1'b1;
      end
      if (i_close_valid) begin
        full_r[i_close_bank] <= 1'b1;
      end
      if (advance) begin
        fix_valid_r <= more;
      end
      if (advance && more) begin
        index_r <= index_r + 1'b1;
      end
      done_valid_r <= finish;
      if (finish) begin
        busy_r[read_bank_r] <= 1'b0;
        full_r[read_bank_r] <= 1'b0;
        read_bank_r         <= !read_bank_r;
        index_r             <= '0;
      end
    end
  end

  // BANK CONTENT
  always_ff @(posedge i_clk) begin
    if (i_open_valid) begin
      desc_r[i_open_bank] <= i_open_desc;
    end
    if (i_root_valid) begin
      pos_r[i_root_bank][i_root_index]  <= i_root_pos;
      mask_r[i_root_bank][i_root_index] <= i_root_mask;
    end
    if (i_close_valid) begin
      fail_r[i_close_bank]  <= i_close_fail;
      bytes_r[i_close_bank] <= i_close_bytes;
      bits_r[i_close_bank]  <= i_close_bits;
    end
  end

  // OUTPUT REGISTERS
  always_ff @(posedge i_clk) begin
    if (advance && more) begin
      fix_desc_r <= desc_r[read_bank_r];
      fix_pos_r  <= pos_r[read_bank_r][index_r[INDEX_W-1:0]];
      fix_mask_r <= mask_r[read_bank_r][index_r[INDEX_W-1:0]];
    end
    if (finish) begin
      done_desc_r  <= desc_r[read_bank_r];
      done_fail_r  <= fail_r[read_bank_r];
      done_bytes_r <= bytes_r[read_bank_r];
      done_bits_r  <= bits_r[read_bank_r];
    end
  end

  assign o_fix_valid  = i_rst_n && fix_valid_r;
  assign o_fix_desc   = fix_desc_r;
  assign o_fix_pos    = fix_pos_r;
  assign o_fix_mask   = fix_mask_r;
  assign o_done_valid = i_rst_n && done_valid_r;
  assign o_done_desc  = done_desc_r;
  assign o_done_fail  = done_fail_r;
  assign o_done_bytes = done_bytes_r;
  assign o_done_bits  = done_bits_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_fix_hold :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) o_fix_valid && !i_fix_ready |=> o_fix_valid && $stable(
      o_fix_pos
  ) && $stable(
      o_fix_mask
  ) && $stable(
      o_fix_desc
  ));

  a_fix_in_packet :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) o_fix_valid |-> (o_fix_pos < POS_W'(RS_N)));

  a_done_alone :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) o_done_valid |-> !o_fix_valid);

  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) o_done_valid |=> !o_done_valid);

  a_done_counts :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) o_done_valid |-> (o_done_bytes <= BYTES_W'(RS_T)) && (o_done_bits >= BITS_W'(o_done_bytes)) &&
      (o_done_bits <= BITS_W'(8 * o_done_bytes)) && !(o_done_fail && (o_done_bytes != '0)));

  a_root_open_bank :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) i_root_valid |-> busy_r[i_root_bank] && !full_r[i_root_bank]);

  a_close_open_bank :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) i_close_valid |-> busy_r[i_close_bank] && !full_r[i_close_bank]);

  a_open_free_bank :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) i_open_valid |-> !busy_r[i_open_bank]);
`endif

endmodule
