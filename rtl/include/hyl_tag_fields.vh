// Tag and line conversions of the tag pipeline, included inside a module that
// defines SET_W, TAG_W and SLICE_ID

// Line bits kept in the tag: everything above the set index except PA[18:16]
function [TAG_W-1:0] tag_of;
  input [`HYL_LINE_W-1:0] line_addr;
  integer bit_index;
  integer kept;
  begin
    tag_of = {TAG_W{1'b0}};
    kept   = 0;
    for (bit_index = SET_W; bit_index < `HYL_LINE_W; bit_index = bit_index + 1) begin
      if ((bit_index < 10) || (bit_index > 12)) begin
        tag_of[kept] = line_addr[bit_index];
        kept = kept + 1;
      end
    end
  end
endfunction

// PA[16], PA[17] and PA[18] each sit in one term of the slice fold
function [`HYL_LINE_W-1:0] line_of;
  input [TAG_W-1:0] tag;
  input [SET_W-1:0] set;
  integer bit_index;
  integer kept;
  integer term;
  reg folded;
  begin
    line_of = {`HYL_LINE_W{1'b0}};
    kept = 0;
    for (bit_index = 0; bit_index < `HYL_LINE_W; bit_index = bit_index + 1) begin
      if (bit_index < SET_W) begin
        line_of[bit_index] = set[bit_index];
      end else if ((bit_index < 10) || (bit_index > 12)) begin
        line_of[bit_index] = tag[kept];
        kept = kept + 1;
      end
    end
    for (bit_index = 10; bit_index <= 12; bit_index = bit_index + 1) begin
      folded = SLICE_ID[bit_index%3];
      for (term = bit_index % 3; term < `HYL_LINE_W; term = term + 3) begin
        if (term != bit_index) begin
          folded = folded ^ line_of[term];
        end
      end
      line_of[bit_index] = folded;
    end
  end
endfunction
