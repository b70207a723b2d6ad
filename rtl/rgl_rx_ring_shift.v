// Receive ring part shifter: places the entries of one stream place at their offset in the merged source.

module rgl_rx_ring_shift #(
    parameter IN  = 59,  // entries of the part
    parameter OUT = 64,  // entries of the merged source
    parameter EW  = 37,  // bits per entry
    parameter AW  = 7    // shift amount bits, OUT + IN - 1 must fit
) (
    input  wire [ IN*EW-1:0] in_data,
    input  wire [    AW-1:0] amount,   // OUT less the position of entry 0
    input  wire              enable,
    output wire [OUT*EW-1:0] out_data
);

  integer                   b;
  reg     [(IN+OUT)*EW-1:0] wide;

  // Entry 0 of the part sits at entry OUT of the wide vector, and a right
  // shift by the amount brings it to its position, so one shifter serves
  // negative positions (taken entries drop off the low end) and positive ones.
  always @* begin
    wide = {in_data, {(OUT * EW) {1'b0}}};
    for (b = 0; b < AW; b = b + 1) begin
      if (amount[b]) begin
        wide = wide >> (EW * (1 << b));
      end
    end
  end

  assign out_data = enable ? wide[OUT*EW-1:0] : {(OUT * EW) {1'b0}};

endmodule
