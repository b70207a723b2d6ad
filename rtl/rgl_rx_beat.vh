// One-hot table lookup of the small build's beat parse, included inside the body of each module that walks a beat.

// the union of the rows of a one-hot table that a one-hot set selects
function [WORDS-1:0] row_union;
  input [TW-1:0] table_rows;
  input [WORDS-1:0] select;
  integer entry;
  begin
    row_union = {WORDS{1'b0}};
    for (entry = 0; entry < WORDS; entry = entry + 1) begin
      if (select[entry]) begin
        row_union = row_union | table_rows[WORDS*entry+:WORDS];
      end
    end
  end
endfunction
