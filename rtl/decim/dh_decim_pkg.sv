// Formats, coefficients and context layout of the halfband decimator.
package dh_decim_pkg;

  import dh_pkg::*;

  // HALFBAND GEOMETRY
  localparam int HB1_PAIRS = 6;  // 23 taps
  localparam int HB2_PAIRS = 8;  // 31 taps
  localparam int P1_LEN = 2 * HB1_PAIRS - 1;  // pair samples of the first stage
  localparam int C1_LEN = HB1_PAIRS;  // centre-tap samples of the first stage
  localparam int P2_LEN = 2 * HB2_PAIRS;  // one extra entry, as pair 8 is read after the push
  localparam int C2_LEN = HB2_PAIRS;

  // FORMATS
  localparam int X1_W = IN_W;  // first-stage samples, raw input codes
  localparam int X2_W = 15;  // second-stage samples, first-stage output with 2 fraction bits
  localparam int COEF_W = 16;  // signed, 16 fraction bits
  localparam int OPND_W = 16;  // pre-added operand of a shared multiplier
  localparam int PROD_W = OPND_W + COEF_W;
  localparam int ACC1_W = 28;
  localparam int ACC2_W = 31;
  localparam int SUM_W = 33;  // accumulators of the datapath
  localparam int LANES = 2;  // pairs per cycle, each on two multipliers (I and Q)

  typedef logic signed [COEF_W-1:0] coef_t;

  // Pair coefficients a_k from design_halfbands.py (tap value a_k / 65536 at
  // offsets +-(2k-1) from the centre).
  // The centre tap is 1/2 and is applied as a shift.
  localparam coef_t HB1_COEF[HB1_PAIRS] = '{
      16'sd20556,
      -16'sd6004,
      16'sd2747,
      -16'sd1270,
      16'sd515,
      -16'sd160
  };
  localparam coef_t HB2_COEF[HB2_PAIRS] = '{
      16'sd20733,
      -16'sd6450,
      16'sd3376,
      -16'sd1951,
      16'sd1127,
      -16'sd617,
      16'sd304,
      -16'sd138
  };

  typedef struct packed {
    logic signed [X1_W-1:0] re;
    logic signed [X1_W-1:0] im;
  } x1_t;

  typedef struct packed {
    logic signed [X2_W-1:0] re;
    logic signed [X2_W-1:0] im;
  } x2_t;

  // CONTEXT
  typedef struct packed {
    logic [1:0]               phase;     // input samples since start, modulo D
    x1_t [P1_LEN-1:0]         p1;        // index 0 is the newest
    x1_t [C1_LEN-1:0]         c1;
    x2_t [P2_LEN-1:0]         p2;
    x2_t [C2_LEN-1:0]         c2;
    logic signed [ACC1_W-1:0] part1_re;
    logic signed [ACC1_W-1:0] part1_im;
    logic signed [ACC2_W-1:0] part2_re;
    logic signed [ACC2_W-1:0] part2_im;
  } decim_ctx_t;

  localparam int CTX_W = $bits(decim_ctx_t);

  // PRODUCT SCHEDULE
  // One lane computes one folded tap pair of one stage, I and Q.
  typedef enum logic [1:0] {
    OP_NONE = 2'd0,
    OP_HB1  = 2'd1,
    OP_HB2  = 2'd2
  } op_stage_e;

  typedef struct packed {
    op_stage_e  stage;
    logic [2:0] pair;   // k - 1
  } lane_op_t;

  localparam lane_op_t NOP = '{OP_NONE, 3'd0};

  function automatic lane_op_t h1(int k);
    return '{OP_HB1, 3'(k - 1)};
  endfunction

  function automatic lane_op_t h2(int k);
    return '{OP_HB2, 3'(k - 1)};
  endfunction

  // Lane operation for a phase (D = 4 numbering), group and lane. With D = 2 the
  // phases 0 and 1 are used and the second-stage lanes are ignored.
  function automatic lane_op_t sched(logic [1:0] phase, logic [1:0] group, logic lane);
    lane_op_t op;
    op = NOP;
    case ({
      phase, group, lane
    })
      {2'd0, 2'd0, 1'b0} : op = h1(1);
      {2'd0, 2'd0, 1'b1} : op = h1(2);
      {2'd0, 2'd1, 1'b0} : op = h1(3);
      {2'd0, 2'd1, 1'b1} : op = h1(4);
      {2'd0, 2'd2, 1'b0} : op = h1(5);
      {2'd0, 2'd2, 1'b1} : op = h2(1);
      {2'd1, 2'd0, 1'b0} : op = h1(6);
      {2'd1, 2'd0, 1'b1} : op = h2(2);
      {2'd1, 2'd1, 1'b0} : op = h2(3);
      {2'd1, 2'd1, 1'b1} : op = h2(4);
      {2'd1, 2'd2, 1'b0} : op = h2(5);
      {2'd1, 2'd2, 1'b1} : op = h2(6);
      {2'd2, 2'd0, 1'b0} : op = h1(1);
      {2'd2, 2'd0, 1'b1} : op = h1(2);
      {2'd2, 2'd1, 1'b0} : op = h1(3);
      {2'd2, 2'd1, 1'b1} : op = h1(4);
      {2'd2, 2'd2, 1'b0} : op = h2(7);
      {2'd2, 2'd2, 1'b1} : op = h2(8);
      {2'd3, 2'd0, 1'b0} : op = h1(5);
      {2'd3, 2'd0, 1'b1} : op = h1(6);
      default: op = NOP;
    endcase
    return op;
  endfunction

endpackage
