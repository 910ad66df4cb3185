// Bound checker for hyl_mem_handler
`include "hyl_defs.vh"

module hyl_mem_handler_chk (
    input logic                    clk,
    input logic                    rst,
    input logic                    rd_valid,
    input logic                    rd_ready,
    input logic [`HYL_ENTRY_W-1:0] rd_entry,
    input logic [ `HYL_LINE_W-1:0] rd_line,
    input logic                    rd_done_valid,
    input logic                    wb_alloc_ready,
    input logic [   `HYL_WB_W-1:0] wb_alloc_index,
    input logic                    wb_alloc_valid,
    input logic                    wb_send_valid,
    input logic [   `HYL_WB_W-1:0] wb_send_index,
    input logic [ `HYL_LINE_W-1:0] wb_send_line,
    input logic                    wb_cancel_valid,
    input logic [   `HYL_WB_W-1:0] wb_cancel_index,
    input logic                    wb_idle,
    input logic                    buf_wr_valid,
    input logic                    buf_wr_ready,
    input logic [ `HYL_SLOT_W-1:0] buf_wr_slot,
    input logic                    buf_rd_valid,
    input logic                    buf_rd_ready,
    input logic [ `HYL_SLOT_W-1:0] buf_rd_slot,
    input logic                    buf_rd_data_valid,
    input logic                    m_mem_rd_valid,
    input logic                    m_mem_rd_ready,
    input logic [`HYL_ENTRY_W-1:0] m_mem_rd_id,
    input logic [ `HYL_LINE_W-1:0] m_mem_rd_line,
    input logic                    s_mem_rdata_valid,
    input logic                    s_mem_rdata_ready,
    input logic [`HYL_ENTRY_W-1:0] s_mem_rdata_id,
    input logic                    s_mem_rdata_err,
    input logic                    m_mem_wr_valid,
    input logic                    m_mem_wr_ready,
    input logic [             4:0] m_mem_wr_id,
    input logic [ `HYL_LINE_W-1:0] m_mem_wr_line,
    input logic                    s_mem_wresp_valid,
    input logic [             4:0] s_mem_wresp_id
);

  localparam int WBN = `HYL_WB_ENTRIES;
  localparam int PEND = `HYL_PEND_WRITES;
  localparam int MAX_READS = `HYL_MAX_MEM_READS;

  typedef enum logic [1:0] {
    FREE,
    RESERVED,
    SENT
  } wb_state_t;

  // Shadow of the writeback entries and the pending list, with full lines
  wb_state_t                    wb_state                                            [ WBN];
  logic      [ `HYL_LINE_W-1:0] wb_line                                             [ WBN];
  int                           send_order                                          [   $];
  logic      [        PEND-1:0] pend_valid;
  logic      [ `HYL_LINE_W-1:0] pend_line                                           [PEND];
  int                           reads_out;
  logic      [`HYL_ENTRIES-1:0] read_busy;
  logic      [`HYL_ENTRIES-1:0] read_due;

  wire                          rd_take = rd_valid && rd_ready;
  wire                          rdata_take = s_mem_rdata_valid && s_mem_rdata_ready;

  // Data taken, a cycle late as the completion sees it
  logic                    rdata_taken;
  logic [`HYL_ENTRY_W-1:0] rdata_taken_id;

  always_ff @(posedge clk) begin
    rdata_taken    <= !rst && rdata_take;
    rdata_taken_id <= s_mem_rdata_id;
  end

  wire                          wr_take = m_mem_wr_valid && m_mem_wr_ready;

  logic                         rd_line_written;
  logic                         wr_line_pending;
  logic                         all_free;

  // A read is checked when it is first offered to the port. The handler
  // decides on the offer one cycle ahead, so a send in the offer's own cycle
  // comes after the read and is not a hazard.
  logic                         rd_offer_held;
  wire                          rd_offer_start = m_mem_rd_valid && !rd_offer_held;

  always_ff @(posedge clk) begin
    if (rst) rd_offer_held <= 1'b0;
    else rd_offer_held <= m_mem_rd_valid && !m_mem_rd_ready;
  end

  always_comb begin
    rd_line_written = 1'b0;
    wr_line_pending = 1'b0;
    all_free = 1'b1;
    for (int i = 0; i < WBN; i++) begin
      if (wb_state[i] == SENT && wb_line[i] == m_mem_rd_line) rd_line_written = 1'b1;
      if (wb_state[i] != FREE) all_free = 1'b0;
    end
    for (int p = 0; p < PEND; p++) begin
      if (pend_valid[p] && pend_line[p] == m_mem_rd_line) rd_line_written = 1'b1;
      if (pend_valid[p] && pend_line[p] == m_mem_wr_line) wr_line_pending = 1'b1;
    end
  end

  int head;

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int i = 0; i < WBN; i++) wb_state[i] <= FREE;
      send_order.delete();
      pend_valid <= '0;
      reads_out  <= 0;
      read_busy  <= '0;
      read_due   <= '0;
    end else begin
      if (wb_alloc_valid && wb_alloc_ready) wb_state[wb_alloc_index] <= RESERVED;
      if (wb_send_valid) begin
        wb_state[wb_send_index] <= SENT;
        wb_line[wb_send_index]  <= wb_send_line;
        send_order.push_back(int'(wb_send_index));
      end
      if (wb_cancel_valid) wb_state[wb_cancel_index] <= FREE;
      if (wr_take && send_order.size() > 0) begin
        head = send_order.pop_front();
        wb_state[head] <= FREE;
      end
      if (wr_take && int'(m_mem_wr_id) < PEND) begin
        pend_valid[m_mem_wr_id] <= 1'b1;
        pend_line[m_mem_wr_id]  <= m_mem_wr_line;
      end
      if (s_mem_wresp_valid && int'(s_mem_wresp_id) < PEND) pend_valid[s_mem_wresp_id] <= 1'b0;
      reads_out <= reads_out + int'(rd_take) - int'(rdata_take);
      if (rd_take) read_busy[rd_entry] <= 1'b1;
      if (rd_done_valid) read_busy[rdata_taken_id] <= 1'b0;
      if (rd_take) read_due[rd_entry] <= 1'b1;
      if (rdata_take) read_due[s_mem_rdata_id] <= 1'b0;
    end
  end

  // Caller's side of the writeback buffer
  a_alloc_free :
  assert property (@(posedge clk) disable iff (rst)
      wb_alloc_valid && wb_alloc_ready |-> wb_state[wb_alloc_index] == FREE)
  else $error("hyl_mem_handler: allocated writeback entry %0d is not free", wb_alloc_index);

  a_send_reserved :
  assert property (@(posedge clk) disable iff (rst) wb_send_valid |-> wb_state[wb_send_index] == RESERVED)
  else $error("hyl_mem_handler: send of writeback entry %0d that is not reserved", wb_send_index);

  a_cancel_reserved :
  assert property (@(posedge clk) disable iff (rst)
      wb_cancel_valid |-> wb_state[wb_cancel_index] == RESERVED &&
      !(wb_send_valid && wb_send_index == wb_cancel_index))
  else
    $error("hyl_mem_handler: cancel of writeback entry %0d that is not reserved", wb_cancel_index);

  a_read_entry_idle :
  assert property (@(posedge clk) disable iff (rst) rd_take |-> !read_busy[rd_entry])
  else $error("hyl_mem_handler: second read for entry %0d", rd_entry);

  // Read-after-write and write-after-write ordering
  a_no_read_of_written_line :
  assert property (@(posedge clk) disable iff (rst) rd_offer_start |-> !rd_line_written)
  else
    $error(
        "hyl_mem_handler: read of line %h offered while a write to it is pending", m_mem_rd_line
    );

  a_no_second_write :
  assert property (@(posedge clk) disable iff (rst) wr_take |-> !wr_line_pending)
  else
    $error("hyl_mem_handler: second write of line %h before the first's response", m_mem_wr_line);

  a_write_index :
  assert property (@(posedge clk) disable iff (rst) wr_take |-> int'(m_mem_wr_id) < PEND && !pend_valid[m_mem_wr_id])
  else $error("hyl_mem_handler: write with busy or invalid pending index %0d", m_mem_wr_id);

  a_write_in_order :
  assert property (@(posedge clk) disable iff (rst)
      wr_take |-> send_order.size() > 0 && wb_line[send_order[0]] == m_mem_wr_line)
  else $error("hyl_mem_handler: write out of send order");

  a_response_known :
  assert property (@(posedge clk) disable iff (rst)
      s_mem_wresp_valid |-> int'(s_mem_wresp_id) < PEND && pend_valid[s_mem_wresp_id])
  else $error("hyl_mem_handler: write response for idle index %0d", s_mem_wresp_id);

  // Limits
  a_read_limit :
  assert property (@(posedge clk) disable iff (rst) reads_out <= MAX_READS)
  else $error("hyl_mem_handler: %0d reads outstanding", reads_out);

  a_read_refused_at_limit :
  assert property (@(posedge clk) disable iff (rst) rd_take |-> reads_out < MAX_READS)
  else $error("hyl_mem_handler: read taken with %0d outstanding", reads_out);

  // Handshakes
  a_rd_out_stable :
  assert property (@(posedge clk) disable iff (rst)
      !rst && m_mem_rd_valid && !m_mem_rd_ready |=> m_mem_rd_valid && $stable(
      {m_mem_rd_id, m_mem_rd_line}
  ))
  else $error("hyl_mem_handler: memory read changed before it was taken");

  a_buf_rd_stable :
  assert property (@(posedge clk) disable iff (rst)
      !rst && buf_rd_valid && !buf_rd_ready |=> buf_rd_valid && $stable(
      buf_rd_slot
  ))
  else $error("hyl_mem_handler: buffer read changed before it was taken");

  a_buf_rd_slot :
  assert property (@(posedge clk) disable iff (rst)
      buf_rd_valid |-> buf_rd_slot >= `HYL_SLOT_WB_OUT && buf_rd_slot < `HYL_SLOTS)
  else $error("hyl_mem_handler: buffer read of slot %0d", buf_rd_slot);

  a_buf_wr_slot :
  assert property (@(posedge clk) disable iff (rst) buf_wr_valid |-> buf_wr_slot < `HYL_ENTRIES)
  else $error("hyl_mem_handler: memory data to slot %0d", buf_wr_slot);

  a_offer_has_data :
  assert property (@(posedge clk) disable iff (rst) m_mem_wr_valid |-> buf_rd_data_valid)
  else $error("hyl_mem_handler: write offered without buffer data");

  // Completion, one cycle after the data, once for every beat taken
  a_done_after_data :
  assert property (@(posedge clk) disable iff (rst) rd_done_valid == rdata_taken)
  else
    $error(
        "hyl_mem_handler: read done %b one cycle after data taken %b", rd_done_valid, rdata_taken
    );

  // The port is held back by the buffer alone
  a_rdata_ready :
  assert property (@(posedge clk) disable iff (rst) s_mem_rdata_ready == buf_wr_ready)
  else $error("hyl_mem_handler: memory read data ready differs from the buffer's");

  a_data_for_read :
  assert property (@(posedge clk) disable iff (rst) rdata_take |-> read_due[s_mem_rdata_id])
  else $error("hyl_mem_handler: read data for entry %0d, which has no read", s_mem_rdata_id);

  a_idle :
  assert property (@(posedge clk) disable iff (rst) wb_idle == (all_free && pend_valid == '0))
  else $error("hyl_mem_handler: wb_idle disagrees with the writeback state");

endmodule

bind hyl_mem_handler hyl_mem_handler_chk u_hyl_mem_handler_chk (
    .clk              (clk),
    .rst              (rst),
    .rd_valid         (rd_valid),
    .rd_ready         (rd_ready),
    .rd_entry         (rd_entry),
    .rd_line          (rd_line),
    .rd_done_valid    (rd_done_valid),
    .wb_alloc_ready   (wb_alloc_ready),
    .wb_alloc_index   (wb_alloc_index),
    .wb_alloc_valid   (wb_alloc_valid),
    .wb_send_valid    (wb_send_valid),
    .wb_send_index    (wb_send_index),
    .wb_send_line     (wb_send_line),
    .wb_cancel_valid  (wb_cancel_valid),
    .wb_cancel_index  (wb_cancel_index),
    .wb_idle          (wb_idle),
    .buf_wr_valid     (buf_wr_valid),
    .buf_wr_ready     (buf_wr_ready),
    .buf_wr_slot      (buf_wr_slot),
    .buf_rd_valid     (buf_rd_valid),
    .buf_rd_ready     (buf_rd_ready),
    .buf_rd_slot      (buf_rd_slot),
    .buf_rd_data_valid(buf_rd_data_valid),
    .m_mem_rd_valid   (m_mem_rd_valid),
    .m_mem_rd_ready   (m_mem_rd_ready),
    .m_mem_rd_id      (m_mem_rd_id),
    .m_mem_rd_line    (m_mem_rd_line),
    .s_mem_rdata_valid(s_mem_rdata_valid),
    .s_mem_rdata_ready(s_mem_rdata_ready),
    .s_mem_rdata_id   (s_mem_rdata_id),
    .s_mem_rdata_err  (s_mem_rdata_err),
    .m_mem_wr_valid   (m_mem_wr_valid),
    .m_mem_wr_ready   (m_mem_wr_ready),
    .m_mem_wr_id      (m_mem_wr_id),
    .m_mem_wr_line    (m_mem_wr_line),
    .s_mem_wresp_valid(s_mem_wresp_valid),
    .s_mem_wresp_id   (s_mem_wresp_id)
);
