// FFT unit definitions

package mgo_fft_pkg;

  import mgo_pkg::*;

  // Bank word of two samples, and the magnitude estimate of one sample
  localparam int WordWidth = 2 * $bits(cplx16_t);
  localparam int MagWidth = SampleWidth + 1;

  // Buffer owners, granted in this order
  typedef enum logic [2:0] {
    OwnFree    = 3'd0,
    OwnCapture = 3'd1,
    OwnDelay   = 3'd2,
    OwnWait    = 3'd3,
    OwnXform   = 3'd4,
    OwnQueued  = 3'd5,
    OwnReadout = 3'd6
  } buf_owner_e;

endpackage
