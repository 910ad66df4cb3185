// Bound checker for hyl_fifo: words leave in the order they came, each once
module hyl_fifo_fv_chk #(
    parameter WIDTH = 8
) (
    input logic             clk,
    input logic             rst,
    input logic             s_valid,
    input logic             s_ready,
    input logic [WIDTH-1:0] s_data,
    input logic             m_valid,
    input logic             m_ready,
    input logic [WIDTH-1:0] m_data
);

  wire              push = s_valid && s_ready;
  wire              pop = m_valid && m_ready;

  // Reference queue of the words inside
  logic [WIDTH-1:0] stored                    [$];
  logic             expected_valid;
  logic [WIDTH-1:0] expected_data;

  always_ff @(posedge clk) begin
    if (rst) begin
      stored.delete();
    end else begin
      if (pop && stored.size() > 0) begin
        void'(stored.pop_front());
      end
      if (push) begin
        stored.push_back(s_data);
      end
    end
  end

  always_comb begin
    expected_valid = stored.size() > 0;
    expected_data  = expected_valid ? stored[0] : '0;
  end

  a_no_drop :
  assert property (@(posedge clk) disable iff (rst) m_valid == expected_valid)
  else
    $error(
        "hyl_fifo: m_valid %b with %0d words stored (%m)",
        $sampled(
            m_valid
        ),
        $sampled(
            stored.size()
        )
    );

  a_data_order :
  assert property (@(posedge clk) disable iff (rst) pop |-> m_data == expected_data)
  else $error("hyl_fifo: popped %h, expected %h (%m)", $sampled(m_data), $sampled(expected_data));

endmodule

bind hyl_fifo hyl_fifo_fv_chk #(
    .WIDTH(WIDTH)
) u_hyl_fifo_fv_chk (
    .clk    (clk),
    .rst    (rst),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data)
);
