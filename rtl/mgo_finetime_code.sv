// Fine timing magnitude code

module mgo_finetime_code
  import mgo_pkg::*;
#(
    parameter int ValueWidth = FtPowerWidth
) (
    input  logic [ ValueWidth-1:0] value,
    output logic [FtCodeWidth-1:0] code
);

  localparam int MantWidth = 10;
  localparam int CodeExpWidth = FtCodeWidth - MantWidth;
  localparam int MsbWidth = $clog2(ValueWidth);

  logic [MsbWidth-1:0] msb;

  // Find the highest set bit at or above the mantissa
  always_comb begin
    msb = '0;
    for (int bit_index = MantWidth; bit_index < ValueWidth; bit_index++) begin
      if (value[bit_index]) begin
        msb = MsbWidth'(bit_index);
      end
    end
  end

  // The value below 2^10, else the exponent above ten mantissa bits
  always_comb begin
    if (value < ValueWidth'(1 << MantWidth)) begin
      code = FtCodeWidth'(value);
    end else begin
      code = {
        CodeExpWidth'(msb - MsbWidth'(MantWidth - 1)),
        MantWidth'(value >> (msb - MsbWidth'(MantWidth)))
      };
    end
  end

endmodule
