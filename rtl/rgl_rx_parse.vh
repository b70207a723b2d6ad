// Pointer tables of the receive parse, included in the body of each parse module.
// A pointer travels as two one-hot groups of 8 (word bits 5:3 and 2:0), so a
// lookup selects an entry with one AND gate and no decoder.

localparam HTW = NODES * HW;  // one two-hot table

// TABLE LOOKUP, outer[inner[node]] as an AND-OR tree
function [HW-1:0] ptr_jump;
  input [HTW-1:0] outer;
  input [HTW-1:0] inner;
  input integer node;
  integer entry;
  begin
    ptr_jump = {HW{1'b0}};
    // successors never point backwards
    for (entry = node; entry < NODES; entry = entry + 1) begin
      if (inner[HW*node+8+entry/8] && inner[HW*node+entry%8]) begin
        ptr_jump = ptr_jump | outer[HW*entry+:HW];
      end
    end
  end
endfunction

function [HW-1:0] ptr_hot;
  input integer node;
  begin
    ptr_hot = {HW{1'b0}};
    ptr_hot[8+node/8] = 1'b1;
    ptr_hot[node%8] = 1'b1;
  end
endfunction
