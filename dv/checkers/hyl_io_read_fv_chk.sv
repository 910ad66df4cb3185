// Bound checker for hyl_io_read: R bursts in AR order, each with its ID,
// AxLEN + 1 beats and RLAST on the last
`include "hyl_defs.vh"

module hyl_io_read_fv_chk (
    input logic                    clk,
    input logic                    rst,
    input logic                    s_io_arvalid,
    input logic                    s_io_arready,
    input logic [`HYL_IO_ID_W-1:0] s_io_arid,
    input logic [             7:0] s_io_arlen,
    input logic                    s_io_rvalid,
    input logic                    s_io_rready,
    input logic [`HYL_IO_ID_W-1:0] s_io_rid,
    input logic                    s_io_rlast
);

  wire ar_take = s_io_arvalid && s_io_arready;
  wire r_take = s_io_rvalid && s_io_rready;

  logic [`HYL_IO_ID_W+7:0] bursts[$];
  int beat;
  logic expected_valid;
  logic [`HYL_IO_ID_W-1:0] expected_id;
  logic [7:0] expected_length;

  always_ff @(posedge clk) begin
    if (rst) begin
      bursts.delete();
      beat <= 0;
    end else begin
      if (r_take) begin
        if (s_io_rlast) begin
          if (bursts.size() > 0) void'(bursts.pop_front());
          beat <= 0;
        end else begin
          beat <= beat + 1;
        end
      end
      if (ar_take) bursts.push_back({s_io_arid, s_io_arlen});
    end
  end

  always_comb begin
    expected_valid  = bursts.size() > 0;
    expected_id     = expected_valid ? bursts[0][`HYL_IO_ID_W+7:8] : '0;
    expected_length = expected_valid ? bursts[0][7:0] : '0;
  end

  a_r_in_order :
  assert property (@(posedge clk) disable iff (rst)
      s_io_rvalid |-> expected_valid && s_io_rid == expected_id)
  else
    $error(
        "hyl_io_read: R with ID %h, the oldest burst has ID %h",
        $sampled(
            s_io_rid
        ),
        $sampled(
            expected_id
        )
    );

  a_r_last :
  assert property (@(posedge clk) disable iff (rst)
      s_io_rvalid |-> s_io_rlast == (beat == int'(expected_length)))
  else
    $error(
        "hyl_io_read: RLAST %b at beat %0d of %0d",
        $sampled(
            s_io_rlast
        ),
        $sampled(
            beat
        ),
        $sampled(
            expected_length
        ) + 1
    );

  // The specification's limit of read bursts waiting for R
  a_bursts_in_flight :
  assert property (@(posedge clk) disable iff (rst) bursts.size() <= 16)
  else $error("hyl_io_read: %0d bursts taken and not answered", $sampled(bursts.size()));

endmodule

bind hyl_io_read hyl_io_read_fv_chk u_hyl_io_read_fv_chk (
    .clk         (clk),
    .rst         (rst),
    .s_io_arvalid(s_io_arvalid),
    .s_io_arready(s_io_arready),
    .s_io_arid   (s_io_arid),
    .s_io_arlen  (s_io_arlen),
    .s_io_rvalid (s_io_rvalid),
    .s_io_rready (s_io_rready),
    .s_io_rid    (s_io_rid),
    .s_io_rlast  (s_io_rlast)
);
