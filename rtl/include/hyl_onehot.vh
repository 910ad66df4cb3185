// One-hot helpers of the tracker, included inside a module that defines
// NUM_ENT

// Lowest requesting entry as a one-hot vector. Each bit looks at the
// requests below it through its own OR tree rather than an adder's carry.
function [NUM_ENT-1:0] lowest_of;
  input [NUM_ENT-1:0] want;
  integer k;
  begin
    lowest_of = {NUM_ENT{1'b0}};
    for (k = 0; k < NUM_ENT; k = k + 1) begin
      lowest_of[k] = want[k] && ((want & ~({NUM_ENT{1'b1}} << k)) == {NUM_ENT{1'b0}});
    end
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
