// One-hot picks of the tracker, included inside a module that defines NUM_ENT

// Lowest set bit. Every bit sees the bits below it through a prefix OR of
// log depth. A narrower vector is zero-extended to NUM_ENT bits.
function [NUM_ENT-1:0] lowest_of;
  input [NUM_ENT-1:0] want;
  reg [NUM_ENT-1:0] below;
  integer span;
  begin
    below = want << 1;
    for (span = 1; span < NUM_ENT; span = span * 2) begin
      below = below | (below << span);
    end
    lowest_of = want & ~below;
  end
endfunction

// Round-robin pick. The search starts above entry last and wraps, so last
// itself ranks lowest. The start mask comes from a register, off the path of
// want.
function [NUM_ENT-1:0] first_after;
  input [NUM_ENT-1:0] want;
  input [`HYL_ENTRY_W-1:0] last;
  reg [NUM_ENT-1:0] upper;
  begin
    upper = want & (({NUM_ENT{1'b1}} << last) << 1);
    first_after = (|upper) ? lowest_of(upper) : lowest_of(want);
  end
endfunction

function [`HYL_ENTRY_W-1:0] entry_of;
  input [NUM_ENT-1:0] hot;
  integer k;
  begin
    entry_of = {`HYL_ENTRY_W{1'b0}};
    for (k = 0; k < NUM_ENT; k = k + 1) begin
      if (hot[k]) begin
        entry_of = entry_of | k[`HYL_ENTRY_W-1:0];
      end
    end
  end
endfunction
