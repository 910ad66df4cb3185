`include "hyl_defs.vh"

// Memory reads and the writeback buffer of one slice. A read enters a
// one-entry stage and waits there while its line is being written (in a sent
// writeback entry or in the pending-write list), and its data goes straight
// into the entry's buffer slot, while the tracker hears of it one cycle later
// from the buffer's register. The offer to the port is a flop, so a read's
// line is checked one cycle ahead of its offer. Sent writebacks leave in send
// order: the data is read from the buffer and offered to the port in the next
// cycle, and the offer is repeated until the port takes it. A written line
// then stays in the pending-write list, by a 16-bit key of its line, until
// its response returns.
module hyl_mem_handler #(
    parameter MAX_READS = `HYL_MAX_MEM_READS
) (
    input wire clk,
    input wire rst,

    // Reads from the tracker
    input  wire                    rd_valid,
    output wire                    rd_ready,
    input  wire [`HYL_ENTRY_W-1:0] rd_entry,
    input  wire [ `HYL_LINE_W-1:0] rd_line,
    input  wire                    rd_done_valid,

    // Writeback buffer
    output wire                   wb_alloc_ready,
    output wire [  `HYL_WB_W-1:0] wb_alloc_index,
    input  wire                   wb_alloc_valid,
    input  wire                   wb_send_valid,
    input  wire [  `HYL_WB_W-1:0] wb_send_index,
    input  wire [`HYL_LINE_W-1:0] wb_send_line,
    input  wire                   wb_cancel_valid,
    input  wire [  `HYL_WB_W-1:0] wb_cancel_index,
    output wire                   wb_idle,
    output wire                   wr_err_event,

    // Write fence of a maintenance operation
    input  wire fence_start,
    output wire fence_done,

    // Data buffer
    output wire                       buf_wr_valid,
    input  wire                       buf_wr_ready,
    output wire [    `HYL_SLOT_W-1:0] buf_wr_slot,
    output wire [`HYL_MEM_DATA_W-1:0] buf_wr_data,
    output wire                       buf_wr_err,
    output wire                       buf_rd_valid,
    input  wire                       buf_rd_ready,
    output wire [    `HYL_SLOT_W-1:0] buf_rd_slot,
    input  wire                       buf_rd_data_valid,
    input  wire [`HYL_MEM_DATA_W-1:0] buf_rd_data,

    // Memory port
    output wire                       m_mem_rd_valid,
    input  wire                       m_mem_rd_ready,
    output wire [   `HYL_ENTRY_W-1:0] m_mem_rd_id,
    output wire [    `HYL_LINE_W-1:0] m_mem_rd_line,
    input  wire                       s_mem_rdata_valid,
    output wire                       s_mem_rdata_ready,
    input  wire [   `HYL_ENTRY_W-1:0] s_mem_rdata_id,
    input  wire [`HYL_MEM_DATA_W-1:0] s_mem_rdata,
    input  wire                       s_mem_rdata_err,
    output wire                       m_mem_wr_valid,
    input  wire                       m_mem_wr_ready,
    output wire [                4:0] m_mem_wr_id,
    output wire [    `HYL_LINE_W-1:0] m_mem_wr_line,
    output wire [`HYL_MEM_DATA_W-1:0] m_mem_wr_data,
    input  wire                       s_mem_wresp_valid,
    input  wire [                4:0] s_mem_wresp_id,
    input  wire                       s_mem_wresp_err
);

  localparam WB_ENTRIES = `HYL_WB_ENTRIES;
  localparam PEND_ENTRIES = `HYL_PEND_WRITES;
  localparam PEND_W = 5;
  localparam READ_COUNT_W = 5;
  localparam [31:0] MAX_READS_WORD = MAX_READS;
  localparam [READ_COUNT_W-1:0] READ_LIMIT = MAX_READS_WORD[READ_COUNT_W-1:0];

  // The pending list keeps a 16-bit key of each line, line bit i on key bit
  // i mod 16. The top SLICE_W line bits are left out because the slice hash
  // fixes them. A false match only delays the access.
  localparam KEY_W = 16;
  localparam KEY_LINE_W = `HYL_LINE_W - `HYL_SLICE_W;

  function [KEY_W-1:0] line_key;
    input [KEY_LINE_W-1:0] line;
    begin
      line_key = line[KEY_W-1:0] ^ line[2*KEY_W-1:KEY_W] ^
          {{(3 * KEY_W - KEY_LINE_W) {1'b0}}, line[KEY_LINE_W-1:2*KEY_W]};
    end
  endfunction

  localparam [1:0] WB_FREE = 2'd0;
  localparam [1:0] WB_RESERVED = 2'd1;
  localparam [1:0] WB_SENT = 2'd2;

  integer i;

  // Writeback entries
  reg [1:0] wb_state_reg[0:WB_ENTRIES-1];
  reg [1:0] wb_state_next[0:WB_ENTRIES-1];
  reg [`HYL_LINE_W-1:0] wb_line_reg[0:WB_ENTRIES-1];

  // Pending-write list
  reg [PEND_ENTRIES-1:0] pend_valid_reg;
  reg [PEND_ENTRIES-1:0] pend_valid_next;
  reg [KEY_W-1:0] pend_key_reg[0:PEND_ENTRIES-1];

  // Write offer stage
  reg wr_stage_valid_reg;
  reg wr_stage_valid_next;

  // Read stage and completion
  reg rd_out_valid_reg;
  reg rd_out_valid_next;
  reg rd_issue_reg;
  reg rd_issue_next;
  reg [`HYL_ENTRY_W-1:0] rd_out_entry_reg;
  reg [`HYL_LINE_W-1:0] rd_out_line_reg;
  reg [READ_COUNT_W-1:0] rd_count_reg;
  reg [READ_COUNT_W-1:0] rd_count_next;

  wire [`HYL_LINE_W-1:0] rd_check_line = rd_out_valid_reg ? rd_out_line_reg : rd_line;

  // Free entry for allocation
  reg [WB_ENTRIES-1:0] wb_free;
  reg [WB_ENTRIES-1:0] wb_sent;
  reg [`HYL_WB_W-1:0] wb_first_free;

  always @(*) begin
    wb_first_free = {`HYL_WB_W{1'b0}};
    for (i = WB_ENTRIES - 1; i >= 0; i = i - 1) begin
      wb_free[i] = (wb_state_reg[i] == WB_FREE);
      wb_sent[i] = (wb_state_reg[i] == WB_SENT);
      if (wb_free[i]) begin
        wb_first_free = i[`HYL_WB_W-1:0];
      end
    end
  end

  assign wb_alloc_ready = |wb_free;
  assign wb_alloc_index = wb_first_free;

  // Send order, with the entry after the head visible for the next read
  reg [`HYL_WB_W-1:0] order_reg[0:WB_ENTRIES-1];
  reg [`HYL_WB_W-1:0] order_head_ptr_reg;
  reg [`HYL_WB_W-1:0] order_tail_ptr_reg;
  reg [`HYL_WB_W:0] order_count_reg;
  wire wr_accept;

  wire order_valid = order_count_reg != {(`HYL_WB_W + 1) {1'b0}};
  wire order_has_next = order_count_reg > {{`HYL_WB_W{1'b0}}, 1'b1};
  wire [`HYL_WB_W-1:0] order_head = order_reg[order_head_ptr_reg];
  wire [`HYL_WB_W-1:0] order_next = order_reg[order_head_ptr_reg+1'b1];

  always @(posedge clk) begin
    if (rst) begin
      order_head_ptr_reg <= {`HYL_WB_W{1'b0}};
      order_tail_ptr_reg <= {`HYL_WB_W{1'b0}};
      order_count_reg    <= {(`HYL_WB_W + 1) {1'b0}};
    end else begin
      order_head_ptr_reg <= order_head_ptr_reg + {{(`HYL_WB_W - 1) {1'b0}}, wr_accept};
      order_tail_ptr_reg <= order_tail_ptr_reg + {{(`HYL_WB_W - 1) {1'b0}}, wb_send_valid};
      order_count_reg    <= order_count_reg + {{`HYL_WB_W{1'b0}}, wb_send_valid} -
          {{`HYL_WB_W{1'b0}}, wr_accept};
    end
  end

  always @(posedge clk) begin
    if (wb_send_valid) begin
      order_reg[order_tail_ptr_reg] <= wb_send_index;
    end
  end

  wire [`HYL_LINE_W-1:0] head_line = wb_line_reg[order_head];
  wire [KEY_W-1:0] head_key = line_key(head_line[KEY_LINE_W-1:0]);
  wire [KEY_W-1:0] next_key = line_key(wb_line_reg[order_next][KEY_LINE_W-1:0]);
  wire [KEY_W-1:0] rd_check_key = line_key(rd_check_line[KEY_LINE_W-1:0]);

  // Free pending index and same-line checks
  reg [PEND_W-1:0] pend_first_free;
  reg [PEND_W:0] pend_count;
  reg [PEND_ENTRIES-1:0] head_pend_match;
  reg [PEND_ENTRIES-1:0] next_pend_match;
  reg [PEND_ENTRIES-1:0] rd_pend_match;

  always @(*) begin
    pend_first_free = {PEND_W{1'b0}};
    pend_count = {(PEND_W + 1) {1'b0}};
    for (i = PEND_ENTRIES - 1; i >= 0; i = i - 1) begin
      head_pend_match[i] = pend_valid_reg[i] && (pend_key_reg[i] == head_key);
      next_pend_match[i] = pend_valid_reg[i] && (pend_key_reg[i] == next_key);
      rd_pend_match[i] = pend_valid_reg[i] && (pend_key_reg[i] == rd_check_key);
      pend_count = pend_count + {{PEND_W{1'b0}}, pend_valid_reg[i]};
      if (!pend_valid_reg[i]) begin
        pend_first_free = i[PEND_W-1:0];
      end
    end
  end

  wire pend_full = &pend_valid_reg;

  // The head is read from the buffer in every cycle it may go, and offered in
  // the next. Reading again while an offer is pending keeps the offers of the
  // four slices from falling into step, which would halve the port's write
  // rate. In the cycle the port takes an offer, the entry after the head is
  // read instead, so the writes of one slice can leave back to back. A refused
  // buffer read is repeated for the same slot. The pending index is the first
  // free one in the cycle the port takes the offer.
  wire head_issue = order_valid && !pend_full && !(|head_pend_match);
  wire next_issue = order_has_next && (pend_count < PEND_ENTRIES - 1) &&
      !(|next_pend_match) && (next_key != head_key);

  reg buf_rd_hold_reg;
  reg [`HYL_WB_W-1:0] buf_rd_hold_index_reg;
  wire [`HYL_WB_W-1:0] buf_rd_index = buf_rd_hold_reg ? buf_rd_hold_index_reg :
      wr_accept ? order_next : order_head;
  wire buf_rd_take = buf_rd_valid && buf_rd_ready;

  assign buf_rd_valid = buf_rd_hold_reg || (wr_accept ? next_issue : head_issue);
  assign buf_rd_slot = `HYL_SLOT_WB_OUT + {{(`HYL_SLOT_W - `HYL_WB_W) {1'b0}}, buf_rd_index};

  assign m_mem_wr_valid = wr_stage_valid_reg && buf_rd_data_valid;
  assign m_mem_wr_id = pend_first_free;
  assign m_mem_wr_line = head_line;
  assign m_mem_wr_data = buf_rd_data;
  assign wr_accept = m_mem_wr_valid && m_mem_wr_ready;

  always @(*) begin
    wr_stage_valid_next = buf_rd_take;
  end

  // Writeback entry state
  always @(*) begin
    for (i = 0; i < WB_ENTRIES; i = i + 1) begin
      wb_state_next[i] = wb_state_reg[i];
    end
    if (wb_alloc_valid && wb_alloc_ready) begin
      wb_state_next[wb_first_free] = WB_RESERVED;
    end
    if (wb_send_valid) begin
      wb_state_next[wb_send_index] = WB_SENT;
    end
    if (wb_cancel_valid) begin
      wb_state_next[wb_cancel_index] = WB_FREE;
    end
    if (wr_accept) begin
      wb_state_next[order_head] = WB_FREE;
    end
  end

  // Pending list occupancy
  always @(*) begin
    pend_valid_next = pend_valid_reg;
    if (s_mem_wresp_valid && (s_mem_wresp_id < PEND_ENTRIES)) begin
      pend_valid_next[s_mem_wresp_id] = 1'b0;
    end
    if (wr_accept) begin
      pend_valid_next[pend_first_free] = 1'b1;
    end
  end

  assign wb_idle = (&wb_free) && !(|pend_valid_reg);
  assign wr_err_event = s_mem_wresp_valid && s_mem_wresp_err;

  // Fence: a snapshot of the sent entries and pending writes. A marked entry
  // passes its mark to the pending write it becomes, and a mark clears with
  // the write response.
  reg fence_active_reg;
  reg [WB_ENTRIES-1:0] fence_wb_mark_reg;
  reg [WB_ENTRIES-1:0] fence_wb_mark_next;
  reg [PEND_ENTRIES-1:0] fence_pend_mark_reg;
  reg [PEND_ENTRIES-1:0] fence_pend_mark_next;

  // A marked entry is sent, so only the port's acceptance can free it. The
  // late send index is decoded on its own rather than through the entry state.
  reg [WB_ENTRIES-1:0] wb_written;
  reg [WB_ENTRIES-1:0] wb_sending;

  always @(*) begin
    for (i = 0; i < WB_ENTRIES; i = i + 1) begin
      wb_written[i] = wr_accept && (order_head == i[`HYL_WB_W-1:0]);
      wb_sending[i] = wb_send_valid && (wb_send_index == i[`HYL_WB_W-1:0]);
      fence_wb_mark_next[i] = fence_start ? ((wb_sent[i] && !wb_written[i]) || wb_sending[i]) :
          (fence_wb_mark_reg[i] && !wb_written[i]);
    end
    fence_pend_mark_next = fence_start ? pend_valid_next : (fence_pend_mark_reg & pend_valid_next);
    if (!fence_start && wr_accept && fence_wb_mark_reg[order_head]) begin
      fence_pend_mark_next[pend_first_free] = 1'b1;
    end
  end

  assign fence_done = fence_active_reg && !(|fence_wb_mark_reg) && !(|fence_pend_mark_reg);

  always @(posedge clk) begin
    if (rst) begin
      fence_active_reg    <= 1'b0;
      fence_wb_mark_reg   <= {WB_ENTRIES{1'b0}};
      fence_pend_mark_reg <= {PEND_ENTRIES{1'b0}};
    end else begin
      fence_active_reg    <= fence_start || (fence_active_reg && !fence_done);
      fence_wb_mark_reg   <= fence_wb_mark_next;
      fence_pend_mark_reg <= fence_pend_mark_next;
    end
  end

  // Read-after-write hazard, checked for the staged read or, with the stage
  // empty, for the read the tracker offers. A read is offered to the port in
  // the cycle after its check passes and stays offered, so a write of its line
  // sent in or after that cycle does not take it back.
  reg [WB_ENTRIES-1:0] rd_wb_match;

  always @(*) begin
    for (i = 0; i < WB_ENTRIES; i = i + 1) begin
      rd_wb_match[i] = wb_sent[i] && (wb_line_reg[i] == rd_check_line);
    end
  end

  // A send in this cycle is not yet in the entry state. Its line comes late
  // from the tracker, so any send holds the read for a cycle instead of being
  // compared, and the entry state covers it from the next cycle on.
  wire rd_hazard = (|rd_wb_match) || (|rd_pend_match) || wb_send_valid;

  // Read issue
  wire rd_take = rd_valid && rd_ready;

  assign rd_ready = !rd_out_valid_reg && (rd_count_reg != READ_LIMIT);

  assign m_mem_rd_valid = rd_issue_reg;
  assign m_mem_rd_id = rd_out_entry_reg;
  assign m_mem_rd_line = rd_out_line_reg;

  always @(*) begin
    rd_out_valid_next = rd_out_valid_reg;
    if (rd_issue_reg && m_mem_rd_ready) begin
      rd_out_valid_next = 1'b0;
    end
    if (rd_take) begin
      rd_out_valid_next = 1'b1;
    end
  end

  always @(*) begin
    if (rd_issue_reg) begin
      rd_issue_next = !m_mem_rd_ready;
    end else if (rd_out_valid_reg) begin
      rd_issue_next = !rd_hazard;
    end else begin
      rd_issue_next = rd_take && !rd_hazard;
    end
  end

  // A read counts until the tracker hears of its data, so that the tracker
  // never has more than the limit waiting. The completion is the buffer's
  // register of the data write, one cycle after it, because the buffer is
  // always ready for memory data.
  always @(*) begin
    rd_count_next = rd_count_reg;
    if (rd_take && !rd_done_valid) begin
      rd_count_next = rd_count_reg + 1'b1;
    end else if (rd_done_valid && !rd_take) begin
      rd_count_next = rd_count_reg - 1'b1;
    end
  end

  // Read data into the entry's slot
  assign buf_wr_valid = s_mem_rdata_valid;
  assign buf_wr_slot = {1'b0, s_mem_rdata_id};
  assign buf_wr_data = s_mem_rdata;
  assign buf_wr_err = s_mem_rdata_err;
  assign s_mem_rdata_ready = buf_wr_ready;

  // Control state
  always @(posedge clk) begin
    if (rst) begin
      for (i = 0; i < WB_ENTRIES; i = i + 1) begin
        wb_state_reg[i] <= WB_FREE;
      end
      pend_valid_reg     <= {PEND_ENTRIES{1'b0}};
      wr_stage_valid_reg <= 1'b0;
      buf_rd_hold_reg    <= 1'b0;
      rd_out_valid_reg   <= 1'b0;
      rd_issue_reg       <= 1'b0;
      rd_count_reg       <= {READ_COUNT_W{1'b0}};
    end else begin
      for (i = 0; i < WB_ENTRIES; i = i + 1) begin
        wb_state_reg[i] <= wb_state_next[i];
      end
      pend_valid_reg     <= pend_valid_next;
      wr_stage_valid_reg <= wr_stage_valid_next;
      buf_rd_hold_reg    <= buf_rd_valid && !buf_rd_ready;
      rd_out_valid_reg   <= rd_out_valid_next;
      rd_issue_reg       <= rd_issue_next;
      rd_count_reg       <= rd_count_next;
    end
  end

  // Addresses and identifiers
  always @(posedge clk) begin
    buf_rd_hold_index_reg <= buf_rd_index;
    if (rd_take) begin
      rd_out_entry_reg <= rd_entry;
      rd_out_line_reg  <= rd_line;
    end
    if (wb_send_valid) begin
      wb_line_reg[wb_send_index] <= wb_send_line;
    end
    if (wr_accept) begin
      pend_key_reg[pend_first_free] <= head_key;
    end
  end

endmodule
