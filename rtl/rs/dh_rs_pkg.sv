// Field arithmetic and code constants of the RS(204,188) decoder.
package dh_rs_pkg;

  // CODE
  localparam int GF_W = 8;
  localparam int GF_ORDER = 255;  // multiplicative group of GF(256)
  localparam logic [GF_W:0] GF_POLY = 9'h11D;  // x^8 + x^4 + x^3 + x^2 + 1
  localparam int RS_N = dh_pkg::PKT_BYTES;
  localparam int RS_T = 8;
  localparam int RS_PARITY = 2 * RS_T;

  // Byte 0 is the coefficient of x^(RS_N-1), so position p has the locator root
  // alpha^(RS_N-1-p)^-1 = alpha^(CHIEN_START+p).
  localparam int CHIEN_START = GF_ORDER - (RS_N - 1);

  // FIELD WIDTHS
  localparam int POS_W = 8;  // byte position 0..RS_N-1
  localparam int DEGREE_W = 5;  // locator length 0..RS_PARITY
  localparam int BYTES_W = 4;  // corrected bytes 0..RS_T
  localparam int BITS_W = 7;  // corrected bits 0..8*RS_T
  localparam int INDEX_W = 3;  // fix slot 0..RS_T-1

  typedef logic [GF_W-1:0] gf_t;
  typedef logic [GF_ORDER:0][GF_W-1:0] gf_table_t;

  // Carry-less product reduced by the field polynomial.
  function automatic gf_t gf_mul(gf_t a, gf_t b);
    logic [2*GF_W-2:0] product;
    product = '0;
    for (int i = 0; i < GF_W; i++) begin
      product ^= (2 * GF_W - 1)'({GF_W{b[i]}} & a) << i;
    end
    for (int k = 2 * GF_W - 2; k >= GF_W; k--) begin
      if (product[k]) begin
        product ^= (2 * GF_W - 1)'(GF_POLY) << (k - GF_W);
      end
    end
    return product[GF_W-1:0];
  endfunction

  // Powers of alpha = 0x02, entry k = alpha^(k mod 255).
  function automatic gf_table_t gf_exp_table();
    gf_table_t table_out;
    gf_t value;
    value = 8'h01;
    for (int k = 0; k <= GF_ORDER; k++) begin
      table_out[k] = value;
      value = gf_mul(value, 8'h02);
    end
    return table_out;
  endfunction

  // Multiplicative inverses, with 0 mapped to 0.
  function automatic gf_table_t gf_inverse_table();
    gf_table_t exp_table;
    gf_table_t table_out;
    exp_table = gf_exp_table();
    table_out = '0;
    for (int k = 0; k < GF_ORDER; k++) begin
      table_out[exp_table[k]] = exp_table[(GF_ORDER-k)%GF_ORDER];
    end
    return table_out;
  endfunction

  localparam gf_table_t GF_EXP = gf_exp_table();
  localparam gf_table_t GF_INV = gf_inverse_table();

  function automatic gf_t gf_pow(int exponent);
    return GF_EXP[exponent%GF_ORDER];
  endfunction

  function automatic logic [3:0] popcount8(gf_t value);
    logic [3:0] count;
    count = '0;
    for (int i = 0; i < GF_W; i++) begin
      count += 4'(value[i]);
    end
    return count;
  endfunction

endpackage
