// Farrow prototype coefficients, written by dv/scripts/farrow/farrow.py table.
package dh_interp_coef_pkg;

  localparam int TAPS = 20;
  localparam int PIECES = 10;
  localparam int COEF_FRAC = 15;
  localparam int U_FRAC = 17;
  localparam int W_FRAC = 15;

  // Piece i covers |t| from i to i + 1 output intervals, as c0 + c1 u + .. + c5 u^5
  // with u = |t| - i - 1/2, scaled by 2^COEF_FRAC.
  localparam int C0[PIECES] = '{20734, -6579, 3573, -2192, 1381, -859, 512, -284, 142, -60};
  localparam int C1[PIECES] = '{-41546, 4461, -1508, 695, -363, 211, -110, 63, -53, -55};
  localparam int C2[PIECES] = '{-18855, 29317, -16906, 10555, -6685, 4182, -2535, 1349, -770, 130};
  localparam int C3[PIECES] = '{39539, -21303, 8565, -4606, 2810, -2031, 1165, -857, 860, 445};
  localparam int C4[PIECES] = '{5817, -11926, 10332, -7049, 4478, -2844, 1856, -656, 828, 645};
  localparam int C5[PIECES] = '{-13487, 9773, -6452, 4052, -2703, 2620, -1225, 1319, -1851, -1302};

endpackage
