`include "hyl_defs.vh"

// Address of the next beat of a burst: the current beat's address aligned to
// the size plus one beat, kept inside the bits of the step mask
module hyl_io_addr_next (
    input  wire [ 2:0] size,
    input  wire [11:0] step_mask,
    input  wire [11:0] addr,
    output wire [11:0] next_addr
);

  wire [11:0] beat_bytes = 12'd1 << size;
  wire [11:0] aligned = addr & ~(beat_bytes - 12'd1);
  wire [11:0] stepped = aligned + beat_bytes;

  assign next_addr = (addr & ~step_mask) | (stepped & step_mask);

endmodule
