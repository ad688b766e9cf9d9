// Key equation by inversionless Berlekamp-Massey, then the error evaluator.
module dh_rs_keyeq
  import dh_pkg::pkt_desc_t;
  import dh_rs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // SYNDROMES
    input  logic                      i_syn_valid,
    output logic                      o_syn_ready,
    input  gf_t       [RS_PARITY-1:0] i_syn,
    input  pkt_desc_t                 i_syn_desc,

    // LOCATOR AND EVALUATOR
    output logic o_key_valid,
    input logic i_key_ready,
    output gf_t [RS_T:0] o_locator,
    output gf_t [RS_T-1:0] o_evaluator,
    output logic [DEGREE_W-1:0] o_degree,  // locator length L, above RS_T when uncorrectable
    output pkt_desc_t o_key_desc
);

  localparam int STEP_W = $clog2(RS_PARITY);

  typedef enum logic [2:0] {
    IDLE,
    DISCREPANCY,
    UPDATE,
    EVALUATOR,
    HOLD
  } state_e;

  state_e                    state_r;
  state_e                    state_nxt;
  logic      [   STEP_W-1:0] step_r;
  logic      [   STEP_W-1:0] step_nxt;

  gf_t       [RS_PARITY-1:0] syn_r;
  gf_t       [       RS_T:0] locator_r;
  gf_t       [       RS_T:0] locator_nxt;
  gf_t       [     RS_T-1:0] shift_r;  // B(x), without its x^RS_T term
  gf_t       [     RS_T-1:0] shift_nxt;
  gf_t       [     RS_T-1:0] evaluator_r;
  gf_t                       gamma_r;
  gf_t                       gamma_nxt;
  gf_t                       delta_r;
  logic      [ DEGREE_W-1:0] degree_r;
  logic      [ DEGREE_W-1:0] degree_nxt;
  pkt_desc_t                 desc_r;

  gf_t       [       RS_T:0] window;
  gf_t                       inner;
  logic                      load;
  logic                      lengthen;

  // CONTROL
  assign o_syn_ready = (state_r == IDLE);
  assign load        = i_syn_valid && o_syn_ready;

  always_comb begin
    state_nxt = state_r;
    step_nxt  = step_r;
    case (state_r)
      IDLE: begin
        step_nxt = '0;
        if (i_syn_valid) begin
          state_nxt = DISCREPANCY;
        end
      end
      DISCREPANCY: state_nxt = UPDATE;
      UPDATE: begin
        step_nxt  = step_r + 1'b1;
        state_nxt = (step_r == STEP_W'(RS_PARITY - 1)) ? EVALUATOR : DISCREPANCY;
      end
      EVALUATOR: begin
        step_nxt = step_r + 1'b1;
        if (step_r == STEP_W'(RS_T - 1)) begin
          state_nxt = HOLD;
        end
      end
      HOLD: begin
        if (i_key_ready) begin
          state_nxt = IDLE;
        end
      end
      default: state_nxt = IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= IDLE;
      step_r  <= '0;
    end else begin
      state_r <= state_nxt;
      step_r  <= step_nxt;
    end
  end

  // INNER PRODUCT
  // The discrepancy of step r and the evaluator coefficient r are both
  // sum over j of locator_j * S_(r-j), so one set of multipliers serves both.
  always_comb begin
    inner = '0;
    for (int j = 0; j <= RS_T; j++) begin
      window[j] = (STEP_W'(j) <= step_r) ? syn_r[step_r-STEP_W'(j)] : '0;
      inner ^= gf_mul(locator_r[j], window[j]);
    end
  end

  // LOCATOR UPDATE
  // Coefficients that would pass x^RS_T are dropped. That can only happen when
  // the length grows beyond RS_T, and the packet is then failed anyway.
  assign lengthen = (delta_r != '0) && ({degree_r, 1'b0} <= (DEGREE_W + 1)'(step_r));

  always_comb begin
    for (int j = 0; j <= RS_T; j++) begin
      locator_nxt[j] = gf_mul(gamma_r, locator_r[j]);
      if (j > 0) begin
        locator_nxt[j] ^= gf_mul(delta_r, shift_r[j-1]);
      end
    end
    if (lengthen) begin
      shift_nxt  = locator_r[RS_T-1:0];
      gamma_nxt  = delta_r;
      degree_nxt = DEGREE_W'(step_r) + 1'b1 - degree_r;
    end else begin
      shift_nxt  = {shift_r[RS_T-2:0], gf_t'(0)};
      gamma_nxt  = gamma_r;
      degree_nxt = degree_r;
    end
  end

  // DATAPATH
  always_ff @(posedge i_clk) begin
    case (state_r)
      IDLE: begin
        if (i_syn_valid) begin
          syn_r     <= i_syn;
          desc_r    <= i_syn_desc;
          locator_r <= {{RS_T{gf_t'(0)}}, gf_t'(1)};
          shift_r   <= {{(RS_T - 1) {gf_t'(0)}}, gf_t'(1)};
          gamma_r   <= 8'h01;
          degree_r  <= '0;
        end
      end
      DISCREPANCY: delta_r <= inner;
      UPDATE: begin
        locator_r <= locator_nxt;
        shift_r   <= shift_nxt;
        gamma_r   <= gamma_nxt;
        degree_r  <= degree_nxt;
      end
      EVALUATOR: evaluator_r[step_r[INDEX_W-1:0]] <= inner;
      default: ;
    endcase
  end

  assign o_key_valid = (state_r == HOLD);
  assign o_locator   = locator_r;
  assign o_evaluator = evaluator_r;
  assign o_degree    = degree_r;
  assign o_key_desc  = desc_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam int SOLVE_CYCLES = 1 + 2 * RS_PARITY + RS_T;

  a_solve_time :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) load |-> ##SOLVE_CYCLES o_key_valid)
  else $error("key equation did not finish in %0d cycles", SOLVE_CYCLES);

  a_key_hold :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) o_key_valid && !i_key_ready |=> o_key_valid && $stable(
      o_locator
  ) && $stable(
      o_evaluator
  ) && $stable(
      o_degree
  ) && $stable(
      o_key_desc
  ));

  a_locator_constant_term :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) o_key_valid |-> (o_locator[0] != '0));
`endif

endmodule
