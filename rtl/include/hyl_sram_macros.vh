// ASAP7 SRAM macros, shared by hyl_sram_sp and hyl_sram_1r1w

// Each wrapper includes this inside its module and instantiates the macros of
// its own kind by the index below: 0 to 14 are one-port RAMs and 15 to 17 are
// one-read, one-write register files. The area is the placed area with a 2 um
// halo, in 0.01 um^2.
localparam NUM_MACROS = 18;
localparam FIRST_REGFILE = 15;

function integer macro_depth;
  input integer macro_index;
  begin
    case (macro_index)
      0: macro_depth = 128;
      1: macro_depth = 2048;
      2: macro_depth = 256;
      3: macro_depth = 256;
      4: macro_depth = 256;
      5: macro_depth = 64;
      6: macro_depth = 64;
      7: macro_depth = 64;
      8: macro_depth = 64;
      9: macro_depth = 256;
      10: macro_depth = 256;
      11: macro_depth = 32;
      12: macro_depth = 512;
      13: macro_depth = 64;
      14: macro_depth = 64;
      15: macro_depth = 128;
      16: macro_depth = 32;
      default: macro_depth = 64;
    endcase
  end
endfunction

function integer macro_width;
  input integer macro_index;
  begin
    case (macro_index)
      0: macro_width = 64;
      1: macro_width = 39;
      2: macro_width = 256;
      3: macro_width = 32;
      4: macro_width = 34;
      5: macro_width = 21;
      6: macro_width = 25;
      7: macro_width = 256;
      8: macro_width = 28;
      9: macro_width = 128;
      10: macro_width = 64;
      11: macro_width = 46;
      12: macro_width = 8;
      13: macro_width = 20;
      14: macro_width = 22;
      15: macro_width = 64;
      16: macro_width = 46;
      default: macro_width = 64;
    endcase
  end
endfunction

function integer macro_area;
  input integer macro_index;
  begin
    case (macro_index)
      0: macro_area = 53043;
      1: macro_area = 415070;
      2: macro_area = 327800;
      3: macro_area = 56856;
      4: macro_area = 59478;
      5: macro_area = 14455;
      6: macro_area = 17110;
      7: macro_area = 189230;
      8: macro_area = 18630;
      9: macro_area = 182336;
      10: macro_area = 95312;
      11: macro_area = 15322;
      12: macro_area = 37628;
      13: macro_area = 14166;
      14: macro_area = 15033;
      15: macro_area = 46474;
      16: macro_area = 20966;
      default: macro_area = 39552;
    endcase
  end
endfunction

// Area of the including wrapper's array built from one macro
function integer tile_area;
  input integer macro_index;
  begin
    tile_area = ((DEPTH + macro_depth(macro_index) - 1) / macro_depth(macro_index)) *
        ((WIDTH + macro_width(macro_index) - 1) / macro_width(macro_index)) *
        macro_area(macro_index);
  end
endfunction

// Cheapest macro of one kind, the lower index on a tie
function integer best_macro;
  input integer regfile;
  integer candidate;
  integer first;
  integer last;
  begin
    first = regfile != 0 ? FIRST_REGFILE : 0;
    last = regfile != 0 ? NUM_MACROS : FIRST_REGFILE;
    best_macro = first;
    for (candidate = first + 1; candidate < last; candidate = candidate + 1) begin
      if (tile_area(candidate) < tile_area(best_macro)) begin
        best_macro = candidate;
      end
    end
  end
endfunction

function integer log2_ceil;
  input integer value;
  integer shifted;
  begin
    log2_ceil = 0;
    shifted   = 1;
    while (shifted < value) begin
      shifted   = shifted * 2;
      log2_ceil = log2_ceil + 1;
    end
  end
endfunction
