// Constants and helpers of the acquisition unit.
package cup_acq_pkg;

  // AUTOCORRELATION
  localparam int unsigned AC_LAG = 2048;
  localparam int unsigned AC_SPAN = 4095;  // metric at n covers n - AC_SPAN .. n
  localparam int unsigned PLATEAU_LEN = 512;
  localparam int unsigned WINDOW_MAX = cup_pkg::ACQ_WINDOW_MAX;
  localparam int unsigned ACC_W = 42;  // running sums, split in two halves
  localparam int unsigned ACC_LO_W = 21;
  localparam int unsigned KEY_W = 23;  // exponent 7 bits, mantissa 16 bits

  // CIR
  localparam int unsigned LAG_W = 11;  // lags modulo 2,048
  localparam int unsigned POWER_W = 32;
  localparam int unsigned TOTAL_W = 44;
  localparam int unsigned OUTSIDE_LAGS = 2045;  // every lag but the peak and its neighbours

  // TIMING DISCRIMINATOR
  localparam int unsigned DISC_STEP = 12;
  localparam int unsigned DISC_W = 44;

  // CORDIC
  // Angles are in units of 3 * 2^-24 cycles, so that a phase slope over 12 bins
  // turns into samples by a shift.
  localparam int unsigned ANGLE_W = 24;
  localparam int unsigned CORDIC_STAGES = 20;
  localparam int unsigned CORDIC_XY_W = 24;
  localparam int unsigned CORDIC_FRAC = 5;
  localparam logic signed [ANGLE_W-1:0] HALF_TURN = 24'sd2796203;
  localparam logic [CORDIC_STAGES-1:0][ANGLE_W-1:0] CORDIC_ATAN = {
    24'd2,
    24'd3,
    24'd7,
    24'd14,
    24'd27,
    24'd54,
    24'd109,
    24'd217,
    24'd435,
    24'd869,
    24'd1738,
    24'd3477,
    24'd6953,
    24'd13906,
    24'd27805,
    24'd55556,
    24'd110683,
    24'd218045,
    24'd412674,
    24'd699051
  };

  // HELPERS
  // Position of the highest set bit, zero for zero
  function automatic logic [6:0] lead_one(logic [63:0] value);
    logic [6:0] position;
    position = '0;
    for (int bit_index = 0; bit_index < 64; bit_index++) begin
      if (value[bit_index]) begin
        position = 7'(bit_index);
      end
    end
    return position;
  endfunction

endpackage
