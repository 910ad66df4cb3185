// Bound checker for hyl_mem_handler: reads issue after the writes of their
// line, the free list tells the truth, the issued reads stay in limit, and a
// fence ends only after the writes it waits for
`include "hyl_defs.vh"

module hyl_mem_handler_fv_chk (
    input logic                   clk,
    input logic                   rst,
    input logic                   rd_valid,
    input logic                   rd_ready,
    input logic                   wb_alloc_ready,
    input logic [  `HYL_WB_W-1:0] wb_alloc_index,
    input logic                   wb_alloc_valid,
    input logic                   wb_send_valid,
    input logic [  `HYL_WB_W-1:0] wb_send_index,
    input logic [`HYL_LINE_W-1:0] wb_send_line,
    input logic                   wb_cancel_valid,
    input logic [  `HYL_WB_W-1:0] wb_cancel_index,
    input logic                   m_mem_rd_valid,
    input logic                   m_mem_rd_ready,
    input logic [`HYL_LINE_W-1:0] m_mem_rd_line,
    input logic                   s_mem_rdata_valid,
    input logic                   s_mem_rdata_ready,
    input logic                   m_mem_wr_valid,
    input logic                   m_mem_wr_ready,
    input logic [            4:0] m_mem_wr_id,
    input logic [`HYL_LINE_W-1:0] m_mem_wr_line,
    input logic                   s_mem_wresp_valid,
    input logic [            4:0] s_mem_wresp_id,
    input logic                   fence_start,
    input logic                   fence_done
);

  localparam int WBN = `HYL_WB_ENTRIES;
  localparam int PEND = `HYL_PEND_WRITES;

  wire rd_issue = m_mem_rd_valid && m_mem_rd_ready;
  wire rdata_take = s_mem_rdata_valid && s_mem_rdata_ready;
  wire wr_take = m_mem_wr_valid && m_mem_wr_ready;

  // Entries in use and lines being written, from the handshakes alone
  logic [WBN-1:0] in_use;
  logic [WBN-1:0] sent;
  logic [`HYL_LINE_W-1:0] sent_line[WBN];
  int send_order[$];
  logic [PEND-1:0] pending;
  logic [`HYL_LINE_W-1:0] pending_line[PEND];
  int reads_issued;

  always_ff @(posedge clk) begin
    if (rst) begin
      in_use <= '0;
      sent   <= '0;
      send_order.delete();
      pending <= '0;
      reads_issued <= 0;
    end else begin
      if (wb_alloc_valid && wb_alloc_ready) in_use[wb_alloc_index] <= 1'b1;
      if (wb_send_valid) begin
        sent[wb_send_index] <= 1'b1;
        sent_line[wb_send_index] <= wb_send_line;
        send_order.push_back(int'(wb_send_index));
      end
      if (wb_cancel_valid) in_use[wb_cancel_index] <= 1'b0;
      if (wr_take && send_order.size() > 0) begin
        automatic int written = send_order.pop_front();
        in_use[written] <= 1'b0;
        sent[written]   <= 1'b0;
      end
      if (s_mem_wresp_valid && int'(s_mem_wresp_id) < PEND) pending[s_mem_wresp_id] <= 1'b0;
      if (wr_take && int'(m_mem_wr_id) < PEND) begin
        pending[m_mem_wr_id] <= 1'b1;
        pending_line[m_mem_wr_id] <= m_mem_wr_line;
      end
      reads_issued <= reads_issued + int'(rd_issue) - int'(rdata_take);
    end
  end

  // Fence: the writes sent or pending after the cycle of the start, followed
  // into the pending list
  logic fence_running;
  logic [WBN-1:0] fence_wb;
  logic [PEND-1:0] fence_pend;

  always_ff @(posedge clk) begin
    automatic int written = (wr_take && send_order.size() > 0) ? send_order[0] : -1;
    automatic logic [WBN-1:0] wb_next;
    automatic logic [PEND-1:0] pend_next;
    automatic logic [PEND-1:0] busy_next = pending;
    if (s_mem_wresp_valid && int'(s_mem_wresp_id) < PEND) busy_next[s_mem_wresp_id] = 1'b0;
    if (wr_take && int'(m_mem_wr_id) < PEND) busy_next[m_mem_wr_id] = 1'b1;
    for (int i = 0; i < WBN; i++) begin
      if (fence_start)
        wb_next[i] = (wb_send_valid && wb_send_index == i) || (sent[i] && written != i);
      else wb_next[i] = fence_wb[i] && written != i;
    end
    pend_next = (fence_start ? '1 : fence_pend) & busy_next;
    if (!fence_start && written >= 0 && fence_wb[written] && int'(m_mem_wr_id) < PEND)
      pend_next[m_mem_wr_id] = 1'b1;
    if (rst) begin
      fence_running <= 1'b0;
      fence_wb <= '0;
      fence_pend <= '0;
    end else begin
      fence_running <= fence_start || (fence_running && !fence_done);
      fence_wb <= wb_next;
      fence_pend <= pend_next;
    end
  end

  a_fence_done_running :
  assert property (@(posedge clk) disable iff (rst) fence_done |-> fence_running)
  else $error("hyl_mem_handler: fence done without a fence running");

  a_fence_done_drained :
  assert property (@(posedge clk) disable iff (rst) fence_done |-> fence_wb == '0 && fence_pend == '0)
  else
    $error(
        "hyl_mem_handler: fence done with writes %b and pending writes %b outstanding",
        $sampled(
            fence_wb
        ),
        $sampled(
            fence_pend
        )
    );

  logic read_line_written;

  always_comb begin
    read_line_written = 1'b0;
    for (int i = 0; i < WBN; i++) begin
      if (sent[i] && sent_line[i] == m_mem_rd_line) read_line_written = 1'b1;
    end
    for (int p = 0; p < PEND; p++) begin
      if (pending[p] && pending_line[p] == m_mem_rd_line) read_line_written = 1'b1;
    end
  end

  a_read_issued_after_write :
  assert property (@(posedge clk) disable iff (rst) rd_issue |-> !read_line_written)
  else
    $error(
        "hyl_mem_handler: read of line %h issued while a write to it is buffered or pending",
        $sampled(
            m_mem_rd_line
        )
    );

  a_alloc_ready :
  assert property (@(posedge clk) disable iff (rst) wb_alloc_ready == (in_use != '1))
  else
    $error(
        "hyl_mem_handler: allocation ready %b with entries in use %b",
        $sampled(
            wb_alloc_ready
        ),
        $sampled(
            in_use
        )
    );

  a_issued_within_limit :
  assert property (@(posedge clk) disable iff (rst) reads_issued <= `HYL_MAX_MEM_READS)
  else $error("hyl_mem_handler: %0d reads issued to memory", $sampled(reads_issued));

endmodule

bind hyl_mem_handler hyl_mem_handler_fv_chk u_hyl_mem_handler_fv_chk (
    .clk              (clk),
    .rst              (rst),
    .rd_valid         (rd_valid),
    .rd_ready         (rd_ready),
    .wb_alloc_ready   (wb_alloc_ready),
    .wb_alloc_index   (wb_alloc_index),
    .wb_alloc_valid   (wb_alloc_valid),
    .wb_send_valid    (wb_send_valid),
    .wb_send_index    (wb_send_index),
    .wb_send_line     (wb_send_line),
    .wb_cancel_valid  (wb_cancel_valid),
    .wb_cancel_index  (wb_cancel_index),
    .m_mem_rd_valid   (m_mem_rd_valid),
    .m_mem_rd_ready   (m_mem_rd_ready),
    .m_mem_rd_line    (m_mem_rd_line),
    .s_mem_rdata_valid(s_mem_rdata_valid),
    .s_mem_rdata_ready(s_mem_rdata_ready),
    .m_mem_wr_valid   (m_mem_wr_valid),
    .m_mem_wr_ready   (m_mem_wr_ready),
    .m_mem_wr_id      (m_mem_wr_id),
    .m_mem_wr_line    (m_mem_wr_line),
    .s_mem_wresp_valid(s_mem_wresp_valid),
    .s_mem_wresp_id   (s_mem_wresp_id),
    .fence_start      (fence_start),
    .fence_done       (fence_done)
);
