`include "hyl_defs.vh"

// Core-valid vector, exclusive bit and forwarder after one transaction. The
// same update serves the LLC tag (inclusive build) and the snoop filter entry.
module hyl_presence (
    input wire [`HYL_NUM_CORES-1:0] cv_in,
    input wire                      excl_in,
    input wire [   `HYL_CORE_W-1:0] fwd_in,
    input wire [`HYL_NUM_CORES-1:0] requester,     // one-hot, zero for the I/O bridge
    input wire [   `HYL_CORE_W-1:0] requester_id,
    input wire [               2:0] mode,
    input wire                      kept,          // the snooped owner kept its copy

    output reg [`HYL_NUM_CORES-1:0] cv_out,
    output reg                      excl_out,
    output reg [   `HYL_CORE_W-1:0] fwd_out
);

  wire [`HYL_NUM_CORES-1:0] others = cv_in & ~requester;

  always @(*) begin
    cv_out   = cv_in;
    excl_out = excl_in;
    fwd_out  = fwd_in;
    case (mode)
      `HYL_PMODE_EXCL: begin
        cv_out   = requester;
        excl_out = 1'b1;
        fwd_out  = requester_id;
      end
      `HYL_PMODE_SHARE: begin
        cv_out   = others | requester;
        excl_out = others == {`HYL_NUM_CORES{1'b0}};
        fwd_out  = requester_id;
      end
      `HYL_PMODE_OWNER_SHARE: begin
        cv_out   = kept ? (others | requester) : requester;
        excl_out = !kept;
        fwd_out  = requester_id;
      end
      `HYL_PMODE_REMOVE: begin
        cv_out   = others;
        excl_out = excl_in && (others != {`HYL_NUM_CORES{1'b0}});
      end
      `HYL_PMODE_CLEAR: begin
        cv_out   = {`HYL_NUM_CORES{1'b0}};
        excl_out = 1'b0;
      end
      `HYL_PMODE_KEEP: begin
      end
      default: begin
      end
    endcase
  end

endmodule
