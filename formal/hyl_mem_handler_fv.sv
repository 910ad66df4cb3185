// Formal harness for hyl_mem_handler: the tracker, the data buffer, the
// memory port and the maintenance walker are modelled by their contracts, and
// one symbolic line is followed through the writeback buffer and the
// pending-write list
`include "hyl_defs.vh"

module hyl_mem_handler_fv #(
    parameter MAX_READS = `HYL_MAX_MEM_READS
) (
    input logic clk,
    input logic reset_request,

    input logic                    rd_valid,
    input logic [`HYL_ENTRY_W-1:0] rd_entry,
    input logic [ `HYL_LINE_W-1:0] rd_line,
    input logic                    wb_alloc_valid,
    input logic                    wb_send_valid,
    input logic [   `HYL_WB_W-1:0] wb_send_index,
    input logic [ `HYL_LINE_W-1:0] wb_send_line,
    input logic                    wb_cancel_valid,
    input logic [   `HYL_WB_W-1:0] wb_cancel_index,
    input logic                    fence_start,

    input logic                       buf_wr_ready,
    input logic                       buf_rd_ready,
    input logic [`HYL_MEM_DATA_W-1:0] buf_rd_data,

    input logic                       m_mem_rd_ready,
    input logic                       s_mem_rdata_valid,
    input logic [   `HYL_ENTRY_W-1:0] s_mem_rdata_id,
    input logic [`HYL_MEM_DATA_W-1:0] s_mem_rdata,
    input logic                       s_mem_rdata_err,
    input logic                       m_mem_wr_ready,
    input logic                       s_mem_wresp_valid,
    input logic [                4:0] s_mem_wresp_id,
    input logic                       s_mem_wresp_err
);

  localparam WB_ENTRIES = `HYL_WB_ENTRIES;
  localparam PEND = `HYL_PEND_WRITES;

  // Reset in the first cycle and whenever the environment asks for it
  logic started_reg = 1'b0;
  wire  rst = !started_reg || reset_request;

  always_ff @(posedge clk) begin
    started_reg <= 1'b1;
  end

  // Symbolic line, fixed for the whole trace
  logic [`HYL_LINE_W-1:0] line_reg;

  always_ff @(posedge clk) begin
    line_reg <= line_reg;
  end

  wire                        rd_ready;
  wire                        wb_alloc_ready;
  wire  [      `HYL_WB_W-1:0] wb_alloc_index;
  wire                        wb_idle;
  wire                        wr_err_event;
  wire                        fence_done;
  wire                        buf_wr_valid;
  wire  [    `HYL_SLOT_W-1:0] buf_wr_slot;
  wire  [`HYL_MEM_DATA_W-1:0] buf_wr_data;
  wire                        buf_wr_err;
  wire                        buf_rd_valid;
  wire  [    `HYL_SLOT_W-1:0] buf_rd_slot;
  wire                        m_mem_rd_valid;
  wire  [   `HYL_ENTRY_W-1:0] m_mem_rd_id;
  wire  [    `HYL_LINE_W-1:0] m_mem_rd_line;
  wire                        s_mem_rdata_ready;
  wire                        m_mem_wr_valid;
  wire  [                4:0] m_mem_wr_id;
  wire  [    `HYL_LINE_W-1:0] m_mem_wr_line;
  wire  [`HYL_MEM_DATA_W-1:0] m_mem_wr_data;

  // The data buffer answers a read in the next cycle
  logic                       buf_rd_data_valid_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      buf_rd_data_valid_reg <= 1'b0;
    end else begin
      buf_rd_data_valid_reg <= buf_rd_valid && buf_rd_ready;
    end
  end

  // The buffer's completion of the read data taken in the cycle before
  logic                       rd_done_valid_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      rd_done_valid_reg <= 1'b0;
    end else begin
      rd_done_valid_reg <= buf_wr_valid && buf_wr_ready;
    end
  end

  hyl_mem_handler #(
      .MAX_READS(MAX_READS)
  ) dut (
      .clk              (clk),
      .rst              (rst),
      .rd_valid         (rd_valid),
      .rd_ready         (rd_ready),
      .rd_entry         (rd_entry),
      .rd_line          (rd_line),
      .rd_done_valid    (rd_done_valid_reg),
      .wb_alloc_ready   (wb_alloc_ready),
      .wb_alloc_index   (wb_alloc_index),
      .wb_alloc_valid   (wb_alloc_valid),
      .wb_send_valid    (wb_send_valid),
      .wb_send_index    (wb_send_index),
      .wb_send_line     (wb_send_line),
      .wb_cancel_valid  (wb_cancel_valid),
      .wb_cancel_index  (wb_cancel_index),
      .wb_idle          (wb_idle),
      .wr_err_event     (wr_err_event),
      .fence_start      (fence_start),
      .fence_done       (fence_done),
      .buf_wr_valid     (buf_wr_valid),
      .buf_wr_ready     (buf_wr_ready),
      .buf_wr_slot      (buf_wr_slot),
      .buf_wr_data      (buf_wr_data),
      .buf_wr_err       (buf_wr_err),
      .buf_rd_valid     (buf_rd_valid),
      .buf_rd_ready     (buf_rd_ready),
      .buf_rd_slot      (buf_rd_slot),
      .buf_rd_data_valid(buf_rd_data_valid_reg),
      .buf_rd_data      (buf_rd_data),
      .m_mem_rd_valid   (m_mem_rd_valid),
      .m_mem_rd_ready   (m_mem_rd_ready),
      .m_mem_rd_id      (m_mem_rd_id),
      .m_mem_rd_line    (m_mem_rd_line),
      .s_mem_rdata_valid(s_mem_rdata_valid),
      .s_mem_rdata_ready(s_mem_rdata_ready),
      .s_mem_rdata_id   (s_mem_rdata_id),
      .s_mem_rdata      (s_mem_rdata),
      .s_mem_rdata_err  (s_mem_rdata_err),
      .m_mem_wr_valid   (m_mem_wr_valid),
      .m_mem_wr_ready   (m_mem_wr_ready),
      .m_mem_wr_id      (m_mem_wr_id),
      .m_mem_wr_line    (m_mem_wr_line),
      .m_mem_wr_data    (m_mem_wr_data),
      .s_mem_wresp_valid(s_mem_wresp_valid),
      .s_mem_wresp_id   (s_mem_wresp_id),
      .s_mem_wresp_err  (s_mem_wresp_err)
  );

  wire rd_take = rd_valid && rd_ready;
  wire rd_issue = m_mem_rd_valid && m_mem_rd_ready;
  wire rdata_take = s_mem_rdata_valid && s_mem_rdata_ready;
  wire alloc = wb_alloc_valid && wb_alloc_ready;
  wire wr_take = m_mem_wr_valid && m_mem_wr_ready;

  // ---------------------------------------------------------------------------
  // Shadow of the writeback entries and of their send order

  localparam [1:0] FREE = 2'd0;
  localparam [1:0] RESERVED = 2'd1;
  localparam [1:0] SENT = 2'd2;

  logic [1:0] wb_state_reg[0:WB_ENTRIES-1];
  logic [WB_ENTRIES-1:0] wb_is_line_reg;
  logic [`HYL_WB_W-1:0] order_reg[0:WB_ENTRIES-1];
  logic [`HYL_WB_W-1:0] order_head_reg;
  logic [`HYL_WB_W-1:0] order_tail_reg;
  logic [`HYL_WB_W:0] order_count_reg;

  wire [`HYL_WB_W-1:0] written_entry = order_reg[order_head_reg];

  integer e;

  always_ff @(posedge clk) begin
    if (rst) begin
      for (e = 0; e < WB_ENTRIES; e = e + 1) begin
        wb_state_reg[e] <= FREE;
      end
      order_head_reg  <= '0;
      order_tail_reg  <= '0;
      order_count_reg <= '0;
    end else begin
      if (alloc) begin
        wb_state_reg[wb_alloc_index] <= RESERVED;
      end
      if (wb_send_valid) begin
        wb_state_reg[wb_send_index] <= SENT;
        wb_is_line_reg[wb_send_index] <= (wb_send_line == line_reg);
        order_reg[order_tail_reg] <= wb_send_index;
        order_tail_reg <= order_tail_reg + 1'b1;
      end
      if (wb_cancel_valid) begin
        wb_state_reg[wb_cancel_index] <= FREE;
      end
      if (wr_take) begin
        wb_state_reg[written_entry] <= FREE;
        order_head_reg <= order_head_reg + 1'b1;
      end
      order_count_reg <= order_count_reg + wb_send_valid - wr_take;
    end
  end

  // The tracker sends and cancels only reserved entries
  always_comb begin
    if (!rst) begin
      assume (!wb_send_valid || (wb_state_reg[wb_send_index] == RESERVED));
      assume (!wb_cancel_valid || (wb_state_reg[wb_cancel_index] == RESERVED));
      assume (!(wb_send_valid && wb_cancel_valid && (wb_send_index == wb_cancel_index)));
    end
  end

  logic [WB_ENTRIES-1:0] shadow_free;
  logic line_buffered;

  always_comb begin
    line_buffered = 1'b0;
    for (e = 0; e < WB_ENTRIES; e = e + 1) begin
      shadow_free[e] = (wb_state_reg[e] == FREE);
      if ((wb_state_reg[e] == SENT) && wb_is_line_reg[e]) begin
        line_buffered = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Writes at the memory port and their responses

  logic [PEND-1:0] pend_busy_reg;
  logic [PEND-1:0] pend_is_line_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      pend_busy_reg <= '0;
    end else begin
      if (s_mem_wresp_valid) begin
        pend_busy_reg[s_mem_wresp_id] <= 1'b0;
      end
      if (wr_take) begin
        pend_busy_reg[m_mem_wr_id] <= 1'b1;
        pend_is_line_reg[m_mem_wr_id] <= (m_mem_wr_line == line_reg);
      end
    end
  end

  // Memory answers only writes it has
  always_comb begin
    if (!rst) begin
      assume (!s_mem_wresp_valid || ((s_mem_wresp_id < PEND) && pend_busy_reg[s_mem_wresp_id]));
    end
  end

  wire line_pending = |(pend_busy_reg & pend_is_line_reg);

  // ---------------------------------------------------------------------------
  // Reads, counted from the tracker's side and at the memory port

  logic [5:0] reads_out_reg;
  logic [5:0] reads_issued_reg;
  logic line_read_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      reads_out_reg    <= '0;
      reads_issued_reg <= '0;
      line_read_reg    <= 1'b0;
    end else begin
      reads_out_reg    <= reads_out_reg + rd_take - rdata_take;
      reads_issued_reg <= reads_issued_reg + rd_issue - rdata_take;
      if (rd_take) begin
        line_read_reg <= (rd_line == line_reg);
      end
    end
  end

  // Data only for issued reads, and no writeback of a line while its read
  // waits in the handler
  wire line_read_waiting = m_mem_rd_valid && line_read_reg;

  always_comb begin
    if (!rst) begin
      assume (!s_mem_rdata_valid || (reads_issued_reg != '0));
      assume (!(wb_send_valid && (wb_send_line == line_reg) && line_read_waiting));
    end
  end

  // ---------------------------------------------------------------------------
  // Write fence. The walker starts a fence only while none is running, and the
  // fence must wait for every write that is sent or pending after the cycle
  // of its start, including a write that moves to the pending list later.

  logic fence_running_reg;
  logic fence_had_write_reg;
  logic [WB_ENTRIES-1:0] fence_wb_reg;
  logic [WB_ENTRIES-1:0] fence_wb_next;
  logic [PEND-1:0] fence_pend_reg;
  logic [PEND-1:0] fence_pend_next;
  logic [PEND-1:0] pend_busy_next;

  integer f;

  always_comb begin
    for (f = 0; f < WB_ENTRIES; f = f + 1) begin
      if (fence_start) begin
        fence_wb_next[f] = (wb_send_valid && (wb_send_index == f)) ||
            ((wb_state_reg[f] == SENT) && !(wr_take && (written_entry == f)));
      end else begin
        fence_wb_next[f] = fence_wb_reg[f] && !(wr_take && (written_entry == f));
      end
    end
    for (f = 0; f < PEND; f = f + 1) begin
      pend_busy_next[f] = (pend_busy_reg[f] && !(s_mem_wresp_valid && (s_mem_wresp_id == f))) ||
          (wr_take && (m_mem_wr_id == f));
      fence_pend_next[f] = (fence_start || fence_pend_reg[f]) && pend_busy_next[f];
    end
    if (!fence_start && wr_take && fence_wb_reg[written_entry]) begin
      fence_pend_next[m_mem_wr_id] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      fence_running_reg   <= 1'b0;
      fence_had_write_reg <= 1'b0;
      fence_wb_reg        <= '0;
      fence_pend_reg      <= '0;
    end else begin
      fence_running_reg <= fence_start || (fence_running_reg && !fence_done);
      if (fence_start) begin
        fence_had_write_reg <= (fence_wb_next != '0) || (fence_pend_next != '0);
      end
      fence_wb_reg   <= fence_wb_next;
      fence_pend_reg <= fence_pend_next;
    end
  end

  always_comb begin
    if (!rst) begin
      assume (!(fence_start && fence_running_reg));
    end
  end

  // ---------------------------------------------------------------------------
  // Properties

  // First cycle of an offer to the port
  logic rd_offer_held_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      rd_offer_held_reg <= 1'b0;
    end else begin
      rd_offer_held_reg <= m_mem_rd_valid && !m_mem_rd_ready;
    end
  end

  wire rd_offer_start = m_mem_rd_valid && !rd_offer_held_reg;

  always_comb begin
    if (!rst) begin
      // Read after write
      a_read_offered_after_write :
      assert (!(rd_offer_start && line_read_reg) || !(line_buffered || line_pending));
      a_read_issued_after_write :
      assert (!(rd_issue && (m_mem_rd_line == line_reg)) || !(line_buffered || line_pending));

      // Write after write, in send order
      a_write_after_response : assert (!(wr_take && (m_mem_wr_line == line_reg)) || !line_pending);
      a_write_index : assert (!wr_take || ((m_mem_wr_id < PEND) && !pend_busy_reg[m_mem_wr_id]));
      a_write_in_order :
      assert (!wr_take || ((order_count_reg != '0) && ((m_mem_wr_line == line_reg) == wb_is_line_reg[written_entry])));

      // Read limit and read identity
      a_reads_within_limit : assert (reads_out_reg <= MAX_READS);
      a_issued_within_limit : assert (reads_issued_reg <= MAX_READS);

      // Every entry allocated once and freed once
      a_alloc_free : assert (!alloc || shadow_free[wb_alloc_index]);
      a_alloc_ready : assert (wb_alloc_ready == (|shadow_free));
      a_written_was_sent : assert (!wr_take || (wb_state_reg[written_entry] == SENT));
      a_idle : assert (wb_idle == ((&shadow_free) && (pend_busy_reg == '0)));

      // Fence
      a_fence_done_running : assert (!fence_done || fence_running_reg);
      a_fence_done_drained :
      assert (!fence_done || ((fence_wb_reg == '0) && (fence_pend_reg == '0)));

      c_fence_waited : cover (fence_done && fence_had_write_reg);
      c_write_behind_write : cover (wr_take && (m_mem_wr_line == line_reg) && pend_is_line_reg[0]);
      c_read_at_limit : cover (reads_out_reg == MAX_READS);
    end
  end

  // ---------------------------------------------------------------------------
  // Helper invariants. They tie the shadow to the handler's own state so that
  // the properties above become inductive, and they are proved like the rest.

  localparam WB_W = `HYL_WB_W;

  // The pending list's key of the symbolic line: line bits [38:0] folded onto
  // 16 bits, bit i onto bit i mod 16
  wire [15:0] line_key = line_reg[15:0] ^ line_reg[31:16] ^ {9'd0, line_reg[38:32]};

  integer p;
  integer q;
  logic [WB_W:0] sent_count;
  logic [WB_ENTRIES-1:0] sent_mask;

  always_comb begin
    sent_count = '0;
    for (q = 0; q < WB_ENTRIES; q = q + 1) begin
      sent_mask[q] = (wb_state_reg[q] == SENT);
      sent_count   = sent_count + sent_mask[q];
    end
  end

  genvar g;
  genvar h;
  generate
    for (g = 0; g < WB_ENTRIES; g = g + 1) begin : g_wb
      wire [WB_W-1:0] offset = g[WB_W-1:0] - order_head_reg;
      wire occupied = offset < order_count_reg;

      always_comb begin
        if (!rst) begin
          h_state : assert (dut.wb_state_reg[g] == wb_state_reg[g]);
          h_line :
          assert ((wb_state_reg[g] != SENT) || ((dut.wb_line_reg[g] == line_reg) == wb_is_line_reg[g]));
          h_order : assert (!occupied || (dut.order_reg[g] == order_reg[g]));
          h_order_sent : assert (!occupied || (wb_state_reg[order_reg[g]] == SENT));
        end
      end

      for (h = g + 1; h < WB_ENTRIES; h = h + 1) begin : g_pair
        wire [WB_W-1:0] other_offset = h[WB_W-1:0] - order_head_reg;

        always_comb begin
          if (!rst && occupied && (other_offset < order_count_reg)) begin
            h_order_distinct : assert (order_reg[g] != order_reg[h]);
          end
        end
      end
    end

    for (g = 0; g < PEND; g = g + 1) begin : g_pend
      always_comb begin
        if (!rst && pend_busy_reg[g] && pend_is_line_reg[g]) begin
          h_pend_key : assert (dut.pend_key_reg[g] == line_key);
        end
      end
    end
  endgenerate

  logic head_key_pending;

  always_comb begin
    head_key_pending = 1'b0;
    for (p = 0; p < PEND; p = p + 1) begin
      if (pend_busy_reg[p] && (dut.pend_key_reg[p] == dut.head_key)) begin
        head_key_pending = 1'b1;
      end
    end
  end

  always_comb begin
    if (!rst) begin
      h_order_count : assert (dut.order_count_reg == order_count_reg);
      h_order_head : assert (dut.order_head_ptr_reg == order_head_reg);
      h_order_tail : assert (dut.order_tail_ptr_reg == order_tail_reg);
      h_order_span :
      assert ((order_count_reg <= WB_ENTRIES) && (order_tail_reg == order_head_reg + order_count_reg[WB_W-1:0]));
      h_sent_count : assert (sent_count == order_count_reg);
      h_pend_valid : assert (dut.pend_valid_reg == pend_busy_reg);
      h_stage_data : assert (dut.wr_stage_valid_reg == buf_rd_data_valid_reg);
      h_stage_head :
      assert (!(dut.wr_stage_valid_reg || dut.buf_rd_hold_reg) ||
          ((order_count_reg != '0) && !head_key_pending && !(&pend_busy_reg)));
      h_hold_no_offer : assert (!(dut.buf_rd_hold_reg && dut.wr_stage_valid_reg));
      h_hold_head : assert (!dut.buf_rd_hold_reg || (dut.buf_rd_hold_index_reg == written_entry));
      h_read_count : assert (dut.rd_count_reg == reads_out_reg + rd_done_valid_reg);
      h_count_within_limit : assert (dut.rd_count_reg <= MAX_READS);
      h_read_stage : assert (reads_out_reg == reads_issued_reg + dut.rd_out_valid_reg);
      h_stage_line :
      assert (!dut.rd_out_valid_reg || (line_read_reg == (dut.rd_out_line_reg == line_reg)));
      h_issue_staged : assert (!dut.rd_issue_reg || dut.rd_out_valid_reg);
      h_issue_clear :
      assert (!(dut.rd_issue_reg && line_read_reg) || !(line_buffered || line_pending));
      h_offer_held : assert (!rd_offer_held_reg || dut.rd_issue_reg);
      h_fence_active : assert (dut.fence_active_reg == fence_running_reg);
      h_fence_wb : assert (dut.fence_wb_mark_reg == fence_wb_reg);
      h_fence_pend : assert (dut.fence_pend_mark_reg == fence_pend_reg);
      h_fence_wb_sent : assert ((fence_wb_reg & ~sent_mask) == '0);
      h_fence_pend_busy : assert ((fence_pend_reg & ~pend_busy_reg) == '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Read data goes to the entry's slot at once, and the port's ready is the
  // buffer's and nothing else.

  always_comb begin
    if (!rst) begin
      a_data_to_slot :
      assert ((buf_wr_valid == s_mem_rdata_valid) && (buf_wr_slot == {1'b0, s_mem_rdata_id}) &&
              (buf_wr_err == s_mem_rdata_err) && (buf_wr_data == s_mem_rdata));
      a_rdata_ready : assert (s_mem_rdata_ready == buf_wr_ready);
    end
  end

  wire unused_ok = &{1'b0, wr_err_event, buf_rd_slot, m_mem_wr_data};

endmodule
