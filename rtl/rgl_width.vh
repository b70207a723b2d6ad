// Width codes of the build, included inside the body of each width control module.

localparam WIDTHS = (LANES >= 8) ? 4 : ((LANES >= 4) ? 3 : 2);

function legal;
  input [`RGL_WIDTH_W-1:0] code;
  begin
    legal = ({30'd0, code} < WIDTHS);
  end
endfunction

// active lanes 0 to (LANES >> code) - 1
function [LANES-1:0] lane_mask;
  input [`RGL_WIDTH_W-1:0] code;
  begin
    lane_mask = {LANES{1'b1}} >> (LANES - (LANES >> code));
  end
endfunction
