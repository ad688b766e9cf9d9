// Farrow prototype coefficients, written by dv/scripts/farrow/farrow.py table.
package dh_interp_coef_pkg;

  localparam int TAPS = 16;
  localparam int PIECES = 8;
  localparam int COEF_FRAC = 15;
  localparam int U_FRAC = 17;
  localparam int W_FRAC = 15;

  // Piece i covers |t| from i to i + 1 output intervals, as c0 + c1 u + .. + c4 u^4
  // with u = |t| - i - 1/2, scaled by 2^COEF_FRAC.
  localparam int C0[PIECES] = '{20710, -6508, 3461, -2046, 1220, -698, 380, -189};
  localparam int C1[PIECES] = '{-41341, 4330, -1447, 681, -373, 205, -162, -24};
  localparam int C2[PIECES] = '{-18786, 29018, -16383, 9731, -5802, 3237, -2314, 577};
  localparam int C3[PIECES] = '{35620, -18577, 6915, -3694, 2295, -1377, 1188, -251};
  localparam int C4[PIECES] = '{5918, -11809, 10043, -5998, 3542, -1424, 3491, 1404};

endpackage
