`include "hyl_defs.vh"

// Checks an AXI burst and gives the address bits that step within it. An
// INCR burst steps through its 4 KiB page and a WRAP burst through its
// container. FIXED, the reserved burst type, sizes above the bus width, and
// WRAP bursts of the wrong length or an unaligned start are errors.
module hyl_io_burst_decode (
    input  wire [ 7:0] len,
    input  wire [ 2:0] size,
    input  wire [ 1:0] burst,
    input  wire [11:0] addr,
    output wire        err,
    output wire [11:0] step_mask
);

  localparam [1:0] BURST_INCR = 2'b01;
  localparam [1:0] BURST_WRAP = 2'b10;
  localparam [2:0] SIZE_MAX = 3'd5;
  localparam [11:0] PAGE_MASK = 12'hfff;

  wire [11:0] size_mask = (12'd1 << size) - 12'd1;
  wire [11:0] wrap_mask = ({8'd0, len[3:0]} << size) | size_mask;
  wire wrap_len_ok = (len == 8'd1) || (len == 8'd3) || (len == 8'd7) || (len == 8'd15);
  wire wrap_ok = wrap_len_ok && ((addr & size_mask) == 12'd0);

  assign err = (size > SIZE_MAX) || !((burst == BURST_INCR) || ((burst == BURST_WRAP) && wrap_ok));
  assign step_mask = (burst == BURST_WRAP) ? wrap_mask : PAGE_MASK;

endmodule
