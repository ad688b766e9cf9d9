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

  // Each step takes three cycles on one set of RS_T+1 multipliers: the
  // discrepancy, then one product of the update, then the other product added.
  typedef enum logic [2:0] {
    IDLE,
    DISCREPANCY,
    PRODUCT,
    ACCUMULATE,
    EVALUATOR,
    HOLD
  } state_e;

  state_e                    state_r;
  state_e                    state_nxt;
  logic      [   STEP_W-1:0] step_r;
  logic      [   STEP_W-1:0] step_nxt;

  gf_t       [RS_PARITY-1:0] syn_r;
  gf_t       [       RS_T:0] locator_r;
  gf_t       [       RS_T:0] shift_r;  // B(x)
  gf_t       [     RS_T-1:0] evaluator_r;
  gf_t                       gamma_r;
  gf_t                       delta_r;
  logic                      lengthen_r;
  logic      [ DEGREE_W-1:0] degree_r;
  pkt_desc_t                 desc_r;

  gf_t       [       RS_T:0] window;
  gf_t       [       RS_T:0] shifted;  // x B(x), cut at x^RS_T
  gf_t       [       RS_T:0] factor_a;
  gf_t       [       RS_T:0] factor_b;
  gf_t       [       RS_T:0] product;
  gf_t                       inner;
  logic                      load;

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
      DISCREPANCY: state_nxt = PRODUCT;
      PRODUCT:     state_nxt = ACCUMULATE;
      ACCUMULATE: begin
        if (step_r == STEP_W'(RS_PARITY - 1)) begin
          step_nxt  = '0;
          state_nxt = EVALUATOR;
        end else begin
          step_nxt  = step_r + 1'b1;
          state_nxt = DISCREPANCY;
        end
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
      default:     state_nxt = IDLE;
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

  // SHARED MULTIPLIERS
  // The update is Lambda = gamma Lambda + delta x B. When the length grows,
  // B must become the old Lambda while the old B is still needed, so the
  // PRODUCT cycle swaps them: Lambda takes delta x B and B takes Lambda, and
  // ACCUMULATE adds gamma times the old Lambda from B.
  always_comb begin
    shifted = {shift_r[RS_T-1:0], gf_t'(0)};
    for (int j = 0; j <= RS_T; j++) begin
      window[j] = (STEP_W'(j) <= step_r) ? syn_r[step_r-STEP_W'(j)] : '0;
      case (state_r)
        PRODUCT: begin
          factor_a[j] = lengthen_r ? delta_r : gamma_r;
          factor_b[j] = lengthen_r ? shifted[j] : locator_r[j];
        end
        ACCUMULATE: begin
          factor_a[j] = lengthen_r ? gamma_r : delta_r;
          factor_b[j] = lengthen_r ? shift_r[j] : shifted[j];
        end
        default: begin
          factor_a[j] = window[j];
          factor_b[j] = locator_r[j];
        end
      endcase
      product[j] = gf_mul(factor_a[j], factor_b[j]);
    end
  end

  // The discrepancy of step r and the evaluator coefficient r are both
  // sum over j of locator_j * S_(r-j).
  always_comb begin
    inner = '0;
    for (int j = 0; j <= RS_T; j++) begin
      inner ^= product[j];
    end
  end

  // DATAPATH
  // Coefficients that would pass x^RS_T are dropped. That can only happen when
  // the length grows beyond RS_T, and the packet is then failed anyway.
  always_ff @(posedge i_clk) begin
    case (state_r)
      IDLE: begin
        if (i_syn_valid) begin
          syn_r     <= i_syn;
          desc_r    <= i_syn_desc;
          locator_r <= {{RS_T{gf_t'(0)}}, gf_t'(1)};
          shift_r   <= {{RS_T{gf_t'(0)}}, gf_t'(1)};
          gamma_r   <= 8'h01;
          degree_r  <= '0;
        end
      end
      DISCREPANCY: begin
        delta_r    <= inner;
        lengthen_r <= (inner != '0) && ({degree_r, 1'b0} <= (DEGREE_W + 1)'(step_r));
      end
      PRODUCT: begin
        locator_r <= product;
        if (lengthen_r) begin
          shift_r <= locator_r;
        end
      end
      ACCUMULATE: begin
        locator_r <= locator_r ^ product;
        if (lengthen_r) begin
          gamma_r  <= delta_r;
          degree_r <= DEGREE_W'(step_r) + 1'b1 - degree_r;
        end else begin
          shift_r <= shifted;
        end
      end
      EVALUATOR: evaluator_r[step_r[INDEX_W-1:0]] <= inner;
      default:   ;
    endcase
  end

  assign o_key_valid = (state_r == HOLD);
  assign o_locator   = locator_r;
  assign o_evaluator = evaluator_r;
  assign o_degree    = degree_r;
  assign o_key_desc  = desc_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam int SOLVE_CYCLES = 1 + 3 * RS_PARITY + RS_T;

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
