// Sequence-number subtract and compares with a prefix borrow, included inside the body of each module that defines SEQ_W.

// Borrow into each bit of a - b, bit 0 none. The borrow is formed as a tree so
// that no ripple chain sits on a decision path.
function [SEQ_W-1:0] seq_borrow_in;
  input [SEQ_W-1:0] a;
  input [SEQ_W-1:0] b;
  reg [SEQ_W-1:0] generate_bits;
  reg [SEQ_W-1:0] pass_bits;
  reg [SEQ_W-1:0] generate_prev;
  reg [SEQ_W-1:0] pass_prev;
  integer step;
  integer bit_index;
  begin
    generate_bits = ~a & b;
    pass_bits = ~(a ^ b);
    for (step = 1; step < SEQ_W; step = step * 2) begin
      generate_prev = generate_bits;
      pass_prev = pass_bits;
      for (bit_index = step; bit_index < SEQ_W; bit_index = bit_index + 1) begin
        generate_bits[bit_index] = generate_prev[bit_index] |
            (pass_prev[bit_index] & generate_prev[bit_index-step]);
        pass_bits[bit_index] = pass_prev[bit_index] & pass_prev[bit_index-step];
      end
    end
    seq_borrow_in = {generate_bits[SEQ_W-2:0], 1'b0};
  end
endfunction

// a - b modulo the sequence space
function [SEQ_W-1:0] seq_minus;
  input [SEQ_W-1:0] a;
  input [SEQ_W-1:0] b;
  begin
    seq_minus = a ^ b ^ seq_borrow_in(a, b);
  end
endfunction

// top bit of a - b: a lies in the half of the sequence space before b
function seq_before;
  input [SEQ_W-1:0] a;
  input [SEQ_W-1:0] b;
  reg [SEQ_W-1:0] borrow;
  begin
    borrow = seq_borrow_in(a, b);
    seq_before = a[SEQ_W-1] ^ b[SEQ_W-1] ^ borrow[SEQ_W-1];
  end
endfunction

// a < b as unsigned numbers, the borrow out of a - b
function seq_less;
  input [SEQ_W-1:0] a;
  input [SEQ_W-1:0] b;
  reg [SEQ_W-1:0] borrow;
  begin
    borrow = seq_borrow_in(a, b);
    seq_less = (~a[SEQ_W-1] & b[SEQ_W-1]) | (~(a[SEQ_W-1] ^ b[SEQ_W-1]) & borrow[SEQ_W-1]);
  end
endfunction
