// Shared functions

// Widen a line mask to a beat mask, two beats per line
function [POISON_W-1:0] beat_mask;
  input [LINE_MASK_W-1:0] lines;
  integer line_index;
  begin
    beat_mask = {POISON_W{1'b0}};
    for (line_index = 0; line_index < LINE_MASK_W; line_index = line_index + 1) begin
      beat_mask[2*line_index]   = lines[line_index];
      beat_mask[2*line_index+1] = lines[line_index];
    end
  end
endfunction
