// GF(2^8) helpers for constant tables, included inside a module body.

// multiply by alpha
function [7:0] gf_xtime;
  input [7:0] a;
  reg [8:0] shifted;
  begin
    shifted = {a, 1'b0};
    if (shifted[8]) shifted = shifted ^ `RGL_GF_POLY;
    gf_xtime = shifted[7:0];
  end
endfunction

function [7:0] gf_mul;
  input [7:0] a;
  input [7:0] b;
  integer i;
  reg [7:0] product;
  reg [7:0] shifted;
  begin
    product = 8'h00;
    shifted = a;
    for (i = 0; i < 8; i = i + 1) begin
      if (b[i]) product = product ^ shifted;
      shifted = gf_xtime(shifted);
    end
    gf_mul = product;
  end
endfunction

function [7:0] gf_alpha_pow;
  input integer exponent;
  integer i;
  reg [7:0] power;
  begin
    power = 8'h01;
    for (i = 0; i < exponent; i = i + 1) power = gf_xtime(power);
    gf_alpha_pow = power;
  end
endfunction

// Bit 8q+t is set when product bit q takes operand bit t. Column t is the constant times
// alpha^t.
function [63:0] gf_const_matrix;
  input [7:0] constant;
  integer row;
  integer col;
  reg [7:0] column;
  begin
    gf_const_matrix = 64'd0;
    column = constant;
    for (col = 0; col < 8; col = col + 1) begin
      for (row = 0; row < 8; row = row + 1) gf_const_matrix[8*row+col] = column[row];
      column = gf_xtime(column);
    end
  end
endfunction
