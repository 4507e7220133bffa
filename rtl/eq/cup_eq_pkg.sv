// Equalizer widths and constellation constants.
package cup_eq_pkg;

  import cup_pkg::*;

  // WIDTHS
  localparam int unsigned PROD_W = 2 * SAMPLE_W;  // one 16x16 product
  localparam int unsigned U_W = PROD_W + 1;  // conj(h) * y
  localparam int unsigned POW_W = PROD_W;  // |h|^2
  localparam int unsigned NORM_W = 18;  // normalized u, signed
  localparam int unsigned SHIFT_W = 6;  // signed normalization shift, -16..15
  localparam int unsigned AMP_W = 20;  // 1/sqrt(K) in Q0.20
  localparam int unsigned GUARD_W = 4;  // fraction bits of uf and w
  localparam int unsigned UF_W = NORM_W + GUARD_W;
  localparam int unsigned WP_W = 21;  // A * Pn in Q17.4
  localparam int unsigned DEN_W = 50;  // Pn + nvar in Q.8
  localparam int unsigned MANT_W = 18;  // reciprocal mantissa, Q1.17
  localparam int unsigned NEXP_W = 5;  // exponent of nvar
  localparam int unsigned DEXP_W = 6;  // exponent of the MMSE denominator
  localparam int unsigned SCALE_W = 20;  // LLR scale mantissa
  localparam int unsigned SR_W = 7;  // final right shift, 1..91
  localparam int unsigned REGION_W = 4;
  localparam int unsigned ALPHA_W = 7;
  localparam int unsigned BETA_W = 9;
  localparam int unsigned LINE_W = 31;  // alpha * uf + beta * w
  localparam int unsigned LLR_MAX = 31;
  localparam int unsigned DIM_BITS = 4;  // bits per dimension at 256-QAM
  localparam int unsigned NVAR_FRAC_W = 8;  // nvar is Q24.8
  localparam int unsigned LLR_SCALE_FRAC_W = 6;

  // The LLR product is shifted right by SR_BASE + nvar exponent - scale
  // exponent - normalization shift - LLR_SCALE_FRAC_W to reach output LSBs.
  localparam int unsigned SR_BASE = 44;

  // PIPELINE
  localparam int unsigned LATENCY = 20;  // i_eq to o_llr and o_obs

  // Constellation amplitude 1/sqrt(K) of one PAM level unit, Q0.20
  function automatic logic [AMP_W-1:0] amplitude(mod_e modulation);
    case (modulation)
      MOD_QPSK:   return AMP_W'(741455);
      MOD_16QAM:  return AMP_W'(331588);
      MOD_64QAM:  return AMP_W'(161798);
      MOD_256QAM: return AMP_W'(80422);
      default:    return '0;
    endcase
  endfunction

endpackage
