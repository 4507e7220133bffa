// Types and constants shared by the resampler's modules.
package cup_resamp_pkg;

  import cup_pkg::*;

  // TX INDEX
  localparam int unsigned INDEX_W = 16;  // low bits of TX indices in the decision
  localparam logic [INDEX_W-1:0] ANCHOR_LEAD = 16'd64;
  localparam int unsigned LEAD_W = 21;  // lead to the frame start, whole samples, signed

  typedef struct packed {
    logic [FRAME_W-1:0]              frame;
    logic [SYMBOL_W-1:0]             symbol;
    logic [SAMPLE_IDX_W-1:0] sample;
  } txtag_t;

endpackage
