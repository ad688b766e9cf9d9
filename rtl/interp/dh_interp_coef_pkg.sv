// Farrow prototype coefficients, written by dv/scripts/farrow/farrow.py table.
package dh_interp_coef_pkg;

  localparam int TAPS = 10;
  localparam int PIECES = 5;
  localparam int COEF_FRAC = 15;
  localparam int U_FRAC = 17;
  localparam int W_FRAC = 15;

  // Piece i covers |t| from i to i + 1 output intervals, as c0 + c1 u + .. + c4 u^4
  // with u = |t| - i - 1/2, scaled by 2^COEF_FRAC.
  localparam int C0[PIECES] = '{20440, -5760, 2436, -951, 315};
  localparam int C1[PIECES] = '{-41918, 4786, -1755, 789, -237};
  localparam int C2[PIECES] = '{-17441, 24883, -11338, 3641, -1737};
  localparam int C3[PIECES] = '{38049, -20354, 8069, -3812, 1018};
  localparam int C4[PIECES] = '{4952, -6806, 6619, 1688, 1773};

endpackage
