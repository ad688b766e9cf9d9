// Chien search over the 204 received positions with Forney error values.
module dh_rs_chien
  import dh_pkg::pkt_desc_t;
  import dh_rs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // LOCATOR AND EVALUATOR
    input  logic                     i_key_valid,
    output logic                     o_key_ready,
    input  gf_t       [      RS_T:0] i_locator,
    input  gf_t       [    RS_T-1:0] i_evaluator,
    input  logic      [DEGREE_W-1:0] i_degree,
    input  pkt_desc_t                i_key_desc,

    // FIX BANKS
    input  logic      [        1:0] i_bank_free,
    output logic                    o_open_valid,
    output logic                    o_open_bank,
    output pkt_desc_t               o_open_desc,
    output logic                    o_root_valid,
    output logic                    o_root_bank,
    output logic      [INDEX_W-1:0] o_root_index,
    output logic      [  POS_W-1:0] o_root_pos,
    output gf_t                     o_root_mask,
    output logic                    o_close_valid,
    output logic                    o_close_bank,
    output logic                    o_close_fail,
    output logic      [BYTES_W-1:0] o_close_bytes,
    output logic      [ BITS_W-1:0] o_close_bits
);

  // SEARCH HEAD
  logic                              load;
  logic                              head_busy_r;
  logic [   POS_W-1:0]               head_pos_r;
  logic                              head_last;
  logic                              head_bank_r;
  logic                              alloc_bank_r;
  gf_t                               lambda_zero_r;
  gf_t  [      RS_T:1]               lambda_term_r;
  gf_t  [    RS_T-1:0]               omega_term_r;
  logic [         1:0][DEGREE_W-1:0] degree_r;

  // EVALUATION PIPELINE
  gf_t                               even_sum;
  gf_t                               odd_sum;
  gf_t                               omega_sum;
  logic                              eval_valid_r;
  logic                              eval_first_r;
  logic                              eval_last_r;
  logic                              eval_bank_r;
  logic [   POS_W-1:0]               eval_pos_r;
  gf_t                               eval_even_r;
  gf_t                               eval_odd_r;
  gf_t                               eval_omega_r;

  logic                              inv_valid_r;
  logic                              inv_first_r;
  logic                              inv_last_r;
  logic                              inv_bank_r;
  logic [   POS_W-1:0]               inv_pos_r;
  logic                              inv_root_r;
  gf_t                               inv_odd_r;
  gf_t                               inv_omega_r;

  logic                              value_valid_r;
  logic                              value_first_r;
  logic                              value_last_r;
  logic                              value_bank_r;
  logic [   POS_W-1:0]               value_pos_r;
  logic                              value_root_r;
  gf_t                               value_mask_r;

  // PACKET TOTALS
  logic [ BYTES_W-1:0]               count_r;
  logic [ BYTES_W-1:0]               count_base;
  logic [ BYTES_W-1:0]               count_nxt;
  logic [  BITS_W-1:0]               bits_r;
  logic [  BITS_W-1:0]               bits_base;
  logic [  BITS_W-1:0]               bits_nxt;
  logic                              zero_r;
  logic                              zero_base;
  logic                              zero_nxt;
  logic [DEGREE_W-1:0]               close_degree;

  // LOAD
  // The next packet is loaded in the cycle that evaluates position RS_N-1,
  // so one packet is searched every RS_N cycles.
  assign head_last    = (head_pos_r == POS_W'(RS_N - 1));
  assign o_key_ready  = (!head_busy_r || head_last) && i_bank_free[alloc_bank_r];
  assign load         = i_key_valid && o_key_ready;

  assign o_open_valid = load;
  assign o_open_bank  = alloc_bank_r;
  assign o_open_desc  = i_key_desc;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_busy_r  <= 1'b0;
      head_pos_r   <= '0;
      alloc_bank_r <= 1'b0;
    end else if (load) begin
      head_busy_r  <= 1'b1;
      head_pos_r   <= '0;
      alloc_bank_r <= !alloc_bank_r;
    end else if (head_busy_r) begin
      head_busy_r <= !head_last;
      head_pos_r  <= head_last ? '0 : head_pos_r + 1'b1;
    end
  end

  // TERMS
  // Term j starts at coefficient_j * alpha^(CHIEN_START*j) and steps by alpha^j.
  always_ff @(posedge i_clk) begin
    if (load) begin
      head_bank_r            <= alloc_bank_r;
      degree_r[alloc_bank_r] <= i_degree;
      lambda_zero_r          <= i_locator[0];
      for (int j = 1; j <= RS_T; j++) begin
        lambda_term_r[j] <= gf_mul(i_locator[j], gf_pow(CHIEN_START * j));
      end
      for (int j = 0; j < RS_T; j++) begin
        omega_term_r[j] <= gf_mul(i_evaluator[j], gf_pow(CHIEN_START * j));
      end
    end else if (head_busy_r) begin
      for (int j = 1; j <= RS_T; j++) begin
        lambda_term_r[j] <= gf_mul(lambda_term_r[j], GF_EXP[j]);
      end
      for (int j = 0; j < RS_T; j++) begin
        omega_term_r[j] <= gf_mul(omega_term_r[j], GF_EXP[j]);
      end
    end
  end

  // EVALUATION
  // The first consecutive root is alpha^0, so the Forney value at x = 1/X is
  // X*Omega(x)/Lambda'(x), which is Omega(x) over the odd part of Lambda(x).
  always_comb begin
    even_sum  = lambda_zero_r;
    odd_sum   = '0;
    omega_sum = '0;
    for (int j = 1; j <= RS_T; j++) begin
      if (j % 2 == 0) begin
        even_sum ^= lambda_term_r[j];
      end else begin
        odd_sum ^= lambda_term_r[j];
      end
    end
    for (int j = 0; j < RS_T; j++) begin
      omega_sum ^= omega_term_r[j];
    end
  end

  always_ff @(posedge i_clk) begin
    eval_even_r  <= even_sum;
    eval_odd_r   <= odd_sum;
    eval_omega_r <= omega_sum;
    eval_pos_r   <= head_pos_r;
    eval_first_r <= (head_pos_r == '0);
    eval_last_r  <= head_last;
    eval_bank_r  <= head_bank_r;

    inv_root_r   <= (eval_even_r == eval_odd_r);
    inv_odd_r    <= GF_INV[eval_odd_r];
    inv_omega_r  <= eval_omega_r;
    inv_pos_r    <= eval_pos_r;
    inv_first_r  <= eval_first_r;
    inv_last_r   <= eval_last_r;
    inv_bank_r   <= eval_bank_r;

    value_mask_r  <= gf_mul(inv_omega_r, inv_odd_r);
    value_root_r  <= inv_root_r;
    value_pos_r   <= inv_pos_r;
    value_first_r <= inv_first_r;
    value_last_r  <= inv_last_r;
    value_bank_r  <= inv_bank_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eval_valid_r  <= 1'b0;
      inv_valid_r   <= 1'b0;
      value_valid_r <= 1'b0;
    end else begin
      eval_valid_r  <= head_busy_r;
      inv_valid_r   <= eval_valid_r;
      value_valid_r <= inv_valid_r;
    end
  end

  // ROOTS
  // A packet passes only if the roots among its own RS_N positions number
  // exactly the locator length and every error value is non-zero. Roots that
  // fall in the shortened part are never visited, so they make it fail.
  assign count_base = value_first_r ? '0 : count_r;
  assign bits_base = value_first_r ? '0 : bits_r;
  assign zero_base = value_first_r ? 1'b0 : zero_r;

  assign o_root_valid = value_valid_r && value_root_r && (count_base < BYTES_W'(RS_T));
  assign o_root_bank = value_bank_r;
  assign o_root_index = count_base[INDEX_W-1:0];
  assign o_root_pos = value_pos_r;
  assign o_root_mask = value_mask_r;

  always_comb begin
    count_nxt = count_base;
    bits_nxt  = bits_base;
    zero_nxt  = zero_base;
    if (value_root_r) begin
      count_nxt = (count_base == '1) ? count_base : count_base + 1'b1;
      bits_nxt  = bits_base + BITS_W'(popcount8(value_mask_r));
      zero_nxt  = zero_base || (value_mask_r == '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (value_valid_r) begin
      count_r <= count_nxt;
      bits_r  <= bits_nxt;
      zero_r  <= zero_nxt;
    end
  end

  // CLOSE
  assign close_degree = degree_r[value_bank_r];
  assign o_close_valid = value_valid_r && value_last_r;
  assign o_close_bank = value_bank_r;
  assign o_close_fail  = (close_degree > DEGREE_W'(RS_T)) || (DEGREE_W'(count_nxt) != close_degree)
      || zero_nxt;
  assign o_close_bytes = o_close_fail ? '0 : count_nxt;
  assign o_close_bits = o_close_fail ? '0 : bits_nxt;

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam int SEARCH_CYCLES = RS_N + 3;

  a_search_time :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) load |-> ##SEARCH_CYCLES o_close_valid)
  else $error("Chien search did not close the packet in %0d cycles", SEARCH_CYCLES);

  a_open_free_bank :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) o_open_valid |-> i_bank_free[o_open_bank]);

  a_load_at_boundary :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) load && head_busy_r |-> head_last);
`endif

endmodule
