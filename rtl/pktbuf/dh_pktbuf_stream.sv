// Word prefetch and byte serializer for one packet read out of the packet store.
module dh_pktbuf_stream #(
    parameter int PKT_WORDS = 51,
    parameter int DEPTH = 4,  // words held or in flight
    localparam int WORD_INDEX_W = $clog2(PKT_WORDS + 1),
    localparam int LEVEL_W = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic i_start,
    output logic o_busy,

    output logic                    o_req,
    output logic [WORD_INDEX_W-1:0] o_req_word,
    input  logic                    i_grant,
    input  logic                    i_rdata_valid,
    input  logic [            31:0] i_rdata,

    output logic       o_valid,
    input  logic       i_ready,
    output logic [7:0] o_data,
    output logic       o_first,
    output logic       o_last
);

  localparam int PTR_W = $clog2(DEPTH);

  logic busy_r;
  logic [WORD_INDEX_W-1:0] req_word_r;
  logic [WORD_INDEX_W-1:0] out_word_r;
  logic [1:0] lane_r;
  logic [LEVEL_W-1:0] level_r;  // words held plus reads in flight
  logic [LEVEL_W-1:0] held_r;
  logic [31:0] words_r[DEPTH];
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic take;
  logic pop;
  logic finish;

  // READ REQUESTS
  assign o_busy = busy_r;
  assign o_req = busy_r && (req_word_r != WORD_INDEX_W'(PKT_WORDS)) && (level_r != LEVEL_W'(DEPTH));
  assign o_req_word = req_word_r;

  // BYTE OUTPUT
  assign o_valid = busy_r && (held_r != '0);
  assign o_data = words_r[rd_ptr_r][8*lane_r+:8];
  assign o_first = (out_word_r == '0) && (lane_r == '0);
  assign o_last = (out_word_r == WORD_INDEX_W'(PKT_WORDS - 1)) && (lane_r == 2'd3);

  assign take = o_valid && i_ready;
  assign pop = take && (lane_r == 2'd3);
  assign finish = take && o_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      req_word_r <= '0;
      out_word_r <= '0;
      lane_r <= '0;
      level_r <= '0;
      held_r <= '0;
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
    end else begin
      if (i_start) begin
        busy_r <= 1'b1;
        req_word_r <= '0;
        out_word_r <= '0;
        lane_r <= '0;
      end else if (finish) begin
        busy_r <= 1'b0;
      end

      if (o_req && i_grant) begin
        req_word_r <= req_word_r + WORD_INDEX_W'(1);
      end

      if (take) begin
        lane_r <= lane_r + 2'd1;
      end

      if (pop) begin
        out_word_r <= out_word_r + WORD_INDEX_W'(1);
        rd_ptr_r   <= rd_ptr_r + PTR_W'(1);
      end

      if (i_rdata_valid) begin
        wr_ptr_r <= wr_ptr_r + PTR_W'(1);
      end

      level_r <= level_r + LEVEL_W'(o_req && i_grant) - LEVEL_W'(pop);
      held_r  <= held_r + LEVEL_W'(i_rdata_valid) - LEVEL_W'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rdata_valid) begin
      words_r[wr_ptr_r] <= i_rdata;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r)
  else $error("dh_pktbuf_stream: start while a packet is open");

  a_level_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) level_r <= LEVEL_W'(DEPTH))
  else $error("dh_pktbuf_stream: more than %0d words held or in flight", DEPTH);

  a_held_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r <= level_r)
  else $error("dh_pktbuf_stream: more words held than requested");

  a_empty_at_finish :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) finish |-> level_r == LEVEL_W'(1))
  else $error("dh_pktbuf_stream: words left over at the last byte");

  a_data_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ) && $stable(
      o_last
  ))
  else $error("dh_pktbuf_stream: byte changed while stalled");
`endif

endmodule
