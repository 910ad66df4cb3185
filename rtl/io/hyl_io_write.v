`include "hyl_defs.vh"

// Write half of the I/O bridge. Line operations hold one of 16 slots, whose
// data and strobes sit in an SRAM row per half line. A slot whose data is
// complete sends its IoWrite once the previous operation of its ID has its
// IoReady. A partial write's current line is merged into the rows as its two
// beats arrive, and every acquired slot then sends IoCommit with the whole
// line (or IoCancel after an error) and frees itself on IoDone.
module hyl_io_write (
    input wire clk,
    input wire rst,
    input wire link_up,

    // AXI4 write channels
    input  wire                        s_io_awvalid,
    output wire                        s_io_awready,
    input  wire [    `HYL_IO_ID_W-1:0] s_io_awid,
    input  wire [       `HYL_PA_W-1:0] s_io_awaddr,
    input  wire [                 7:0] s_io_awlen,
    input  wire [                 2:0] s_io_awsize,
    input  wire [                 1:0] s_io_awburst,
    input  wire                        s_io_wvalid,
    output wire                        s_io_wready,
    input  wire [  `HYL_IO_DATA_W-1:0] s_io_wdata,
    input  wire [`HYL_IO_DATA_W/8-1:0] s_io_wstrb,
    output wire                        s_io_bvalid,
    input  wire                        s_io_bready,
    output wire [    `HYL_IO_ID_W-1:0] s_io_bid,
    output wire [                 1:0] s_io_bresp,

    // Line writes toward the request channel
    output wire                   req_valid,
    output wire [`HYL_LINE_W-1:0] req_line,
    output wire [`HYL_TXID_W-1:0] req_txid,
    output wire                   req_full,
    input  wire                   req_take,

    // IoReady and IoDone, and the current line of partial writes
    input wire                   rsp_valid,
    input wire [`HYL_DRSP_W-1:0] rsp_flit,
    input wire                   data_valid,
    input wire [`HYL_DDAT_W-1:0] data_flit,

    // IoCommit, IoCancel and the committed line
    output wire                   m_ursp_valid,
    output wire [`HYL_URSP_W-1:0] m_ursp_flit,
    input  wire                   m_ursp_credit,
    output wire                   m_udat_valid,
    output wire [`HYL_UDAT_W-1:0] m_udat_flit,
    input  wire                   m_udat_credit
);

  localparam SLOTS = 16;
  localparam SLOT_W = 4;
  localparam ROW_W = SLOT_W + 1;
  localparam BURSTS = 16;
  localparam BURST_W = 4;
  localparam BYTES = `HYL_IO_DATA_W / 8;
  localparam ROW_BITS = `HYL_BEAT_W + BYTES;
  localparam DEST_W = `HYL_SLICE_W + `HYL_ENTRY_W;
  localparam URSP_CREDIT_W = 2;
  localparam UDAT_CREDIT_W = 3;
  localparam BEAT_JOB_W = SLOT_W + DEST_W;

  localparam [2:0] S_FREE = 3'd0;
  localparam [2:0] S_FILL = 3'd1;
  localparam [2:0] S_WAIT = 3'd2;
  localparam [2:0] S_ISSUED = 3'd3;
  localparam [2:0] S_MERGE = 3'd4;
  localparam [2:0] S_COMMIT = 3'd5;
  localparam [2:0] S_DONE = 3'd6;

  integer i;

  // ---------------------------------------------------------------------------
  // Slot table

  reg [2:0] state_reg[0:SLOTS-1];
  reg [2:0] state_next[0:SLOTS-1];
  reg [`HYL_LINE_W-1:0] line_reg[0:SLOTS-1];
  reg [BURST_W-1:0] burst_reg[0:SLOTS-1];
  reg [1:0] written_reg[0:SLOTS-1];
  reg [1:0] full_reg[0:SLOTS-1];
  reg [SLOTS-1:0] cancel_reg;
  reg [DEST_W-1:0] dest_reg[0:SLOTS-1];

  reg [SLOTS-1:0] free_mask;
  reg [SLOTS-1:0] wait_mask;
  reg [SLOTS-1:0] commit_mask;
  reg [SLOT_W-1:0] first_free;

  always @(*) begin
    first_free = {SLOT_W{1'b0}};
    for (i = SLOTS - 1; i >= 0; i = i - 1) begin
      free_mask[i]   = (state_reg[i] == S_FREE);
      wait_mask[i]   = (state_reg[i] == S_WAIT);
      commit_mask[i] = (state_reg[i] == S_COMMIT);
      if (free_mask[i]) begin
        first_free = i[SLOT_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Data intake and bursts

  wire burst_free_valid;
  wire [BURST_W-1:0] burst_free_index;
  wire burst_alloc_valid;
  wire [`HYL_IO_ID_W-1:0] burst_alloc_id;
  wire burst_alloc_err;
  wire burst_data_done;
  wire [BURST_W-1:0] burst_data_done_index;
  wire slot_alloc_valid;
  wire [`HYL_LINE_W-1:0] slot_alloc_line;
  wire [BURST_W-1:0] slot_alloc_burst;
  wire [`HYL_IO_ID_W-1:0] slot_alloc_id;
  wire fill_write_valid;
  wire [ROW_W-1:0] fill_write_index;
  wire [`HYL_BEAT_W-1:0] fill_write_data;
  wire [BYTES-1:0] fill_write_strb;
  wire fill_write_run_end;
  wire op_done_valid;
  wire [BURST_W-1:0] op_done_index;
  wire op_done_err;
  reg merge_valid_reg;

  hyl_io_wfill #(
      .SLOT_W (SLOT_W),
      .BURST_W(BURST_W)
  ) u_fill (
      .clk                  (clk),
      .rst                  (rst),
      .link_up              (link_up),
      .s_io_awvalid         (s_io_awvalid),
      .s_io_awready         (s_io_awready),
      .s_io_awid            (s_io_awid),
      .s_io_awaddr          (s_io_awaddr),
      .s_io_awlen           (s_io_awlen),
      .s_io_awsize          (s_io_awsize),
      .s_io_awburst         (s_io_awburst),
      .s_io_wvalid          (s_io_wvalid),
      .s_io_wready          (s_io_wready),
      .s_io_wdata           (s_io_wdata),
      .s_io_wstrb           (s_io_wstrb),
      .burst_free_valid     (burst_free_valid),
      .burst_free_index     (burst_free_index),
      .burst_alloc_valid    (burst_alloc_valid),
      .burst_alloc_id       (burst_alloc_id),
      .burst_alloc_err      (burst_alloc_err),
      .burst_data_done      (burst_data_done),
      .burst_data_done_index(burst_data_done_index),
      .slot_free_valid      (|free_mask),
      .slot_free_index      (first_free),
      .slot_alloc_valid     (slot_alloc_valid),
      .slot_alloc_line      (slot_alloc_line),
      .slot_alloc_burst     (slot_alloc_burst),
      .slot_alloc_id        (slot_alloc_id),
      .port_busy            (merge_valid_reg),
      .row_write_valid      (fill_write_valid),
      .row_write_index      (fill_write_index),
      .row_write_data       (fill_write_data),
      .row_write_strb       (fill_write_strb),
      .row_write_run_end    (fill_write_run_end)
  );

  hyl_io_bursts #(
      .BURSTS (BURSTS),
      .BURST_W(BURST_W)
  ) u_bursts (
      .clk            (clk),
      .rst            (rst),
      .free_valid     (burst_free_valid),
      .free_index     (burst_free_index),
      .alloc_valid    (burst_alloc_valid),
      .alloc_id       (burst_alloc_id),
      .alloc_err      (burst_alloc_err),
      .op_alloc_valid (slot_alloc_valid),
      .op_alloc_index (slot_alloc_burst),
      .data_done_valid(burst_data_done),
      .data_done_index(burst_data_done_index),
      .op_done_valid  (op_done_valid),
      .op_done_index  (op_done_index),
      .op_done_err    (op_done_err),
      .s_io_bvalid    (s_io_bvalid),
      .s_io_bready    (s_io_bready),
      .s_io_bid       (s_io_bid),
      .s_io_bresp     (s_io_bresp)
  );

  // ---------------------------------------------------------------------------
  // Home messages

  wire [`HYL_DRSP_W-1:0] rsp = rsp_flit;
  wire [`HYL_TXID_W-1:0] rsp_txid = rsp[`HYL_DRSP_TXID];
  wire [     SLOT_W-1:0] rsp_slot = rsp_txid[SLOT_W-1:0];
  wire                   rsp_ready = rsp_valid && (rsp[`HYL_DRSP_OP] == `HYL_DRSP_IO_READY);
  wire                   rsp_done = rsp_valid && (rsp[`HYL_DRSP_OP] == `HYL_DRSP_IO_DONE);
  wire [     SLOT_W-1:0] data_slot = data_flit[SLOT_W-1:0];
  wire                   data_beat = data_flit[`HYL_DDAT_BEAT];
  wire                   data_err = data_flit[`HYL_DDAT_ERR];

  assign op_done_valid = rsp_done;
  assign op_done_index = burst_reg[rsp_slot];
  assign op_done_err   = rsp[`HYL_DRSP_ERR] || cancel_reg[rsp_slot];

  // An operation has its IoReady once the response or the last data beat is in
  wire [SLOTS-1:0] ready_mask =
      (rsp_ready ? ({{(SLOTS - 1) {1'b0}}, 1'b1} << rsp_slot) : {SLOTS{1'b0}}) |
      ((data_valid && data_beat) ? ({{(SLOTS - 1) {1'b0}}, 1'b1} << data_slot) : {SLOTS{1'b0}});

  wire [SLOTS-1:0] order_head;
  wire [SLOTS-1:0] order_in_list;
  wire [SLOTS*`HYL_IO_ID_W-1:0] order_ids;

  hyl_io_order #(
      .ENTRIES(SLOTS),
      .INDEX_W(SLOT_W),
      .ID_W   (`HYL_IO_ID_W)
  ) u_order (
      .clk         (clk),
      .rst         (rst),
      .alloc_valid (slot_alloc_valid),
      .alloc_index (first_free),
      .alloc_id    (slot_alloc_id),
      .release_mask(ready_mask),
      .in_list     (order_in_list),
      .head        (order_head),
      .ids         (order_ids)
  );

  // ---------------------------------------------------------------------------
  // IoWrite issue

  wire [ SLOTS-1:0] issue_mask = wait_mask & order_head;
  wire [ SLOTS-1:0] issue_grant;
  reg  [SLOT_W-1:0] issue_pick;

  hyl_rr_arb #(
      .N(SLOTS)
  ) u_issue_arb (
      .clk    (clk),
      .rst    (rst),
      .req    (issue_mask),
      .advance(req_take),
      .grant  (issue_grant)
  );

  always @(*) begin
    issue_pick = {SLOT_W{1'b0}};
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (issue_grant[i]) begin
        issue_pick = issue_pick | i[SLOT_W-1:0];
      end
    end
  end

  assign req_valid = |issue_mask;
  assign req_line  = line_reg[issue_pick];
  assign req_txid  = {2'b01, issue_pick};
  assign req_full  = (written_reg[issue_pick] == 2'b11) && (full_reg[issue_pick] == 2'b11);

  // ---------------------------------------------------------------------------
  // Merge of a partial write's current line. The beat is read against its
  // row in the cycle it arrives and the merged row is written in the next.

  reg [ROW_W-1:0] merge_row_reg;
  reg [`HYL_BEAT_W-1:0] merge_data_reg;
  wire [ROW_BITS-1:0] sram_rdata;
  wire [   BYTES-1:0]   merge_strb = sram_rdata[ROW_BITS-1-:BYTES] &
      {BYTES{written_reg[merge_row_reg[ROW_W-1:1]][merge_row_reg[0]]}};
  reg [`HYL_BEAT_W-1:0] merged;

  always @(*) begin
    for (i = 0; i < BYTES; i = i + 1) begin
      merged[i*8+:8] = merge_strb[i] ? sram_rdata[i*8+:8] : merge_data_reg[i*8+:8];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      merge_valid_reg <= 1'b0;
    end else begin
      merge_valid_reg <= data_valid;
    end
  end

  always @(posedge clk) begin
    if (data_valid) begin
      merge_row_reg  <= {data_slot, data_beat};
      merge_data_reg <= data_flit[`HYL_DDAT_DATA];
    end
  end

  // ---------------------------------------------------------------------------
  // Commit headers, then beats

  wire ursp_credit_ok;
  wire udat_credit_ok;
  wire [SLOTS-1:0] commit_grant;
  reg [SLOT_W-1:0] commit_pick;
  wire beat_job_ready;
  wire beat_job_valid;
  wire [BEAT_JOB_W-1:0] beat_job;
  wire [1:0] beat_job_count;
  reg beat_index_reg;

  always @(*) begin
    commit_pick = {SLOT_W{1'b0}};
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (commit_grant[i]) begin
        commit_pick = commit_pick | i[SLOT_W-1:0];
      end
    end
  end

  wire commit_cancel = cancel_reg[commit_pick];
  wire header_go = (|commit_mask) && ursp_credit_ok && (commit_cancel || beat_job_ready);
  wire beat_go = beat_job_valid && udat_credit_ok && !data_valid;

  hyl_rr_arb #(
      .N(SLOTS)
  ) u_commit_arb (
      .clk    (clk),
      .rst    (rst),
      .req    (commit_mask),
      .advance(header_go),
      .grant  (commit_grant)
  );

  hyl_io_credit #(
      .COUNT_W(URSP_CREDIT_W)
  ) u_ursp_credit (
      .clk      (clk),
      .rst      (rst),
      .credit   (m_ursp_credit),
      .take     (header_go),
      .available(ursp_credit_ok)
  );

  hyl_io_credit #(
      .COUNT_W(UDAT_CREDIT_W)
  ) u_udat_credit (
      .clk      (clk),
      .rst      (rst),
      .credit   (m_udat_credit),
      .take     (beat_go),
      .available(udat_credit_ok)
  );

  hyl_fifo #(
      .DEPTH(2),
      .WIDTH(BEAT_JOB_W)
  ) u_beat_jobs (
      .clk    (clk),
      .rst    (rst),
      .s_valid(header_go && !commit_cancel),
      .s_ready(beat_job_ready),
      .s_data ({commit_pick, dest_reg[commit_pick]}),
      .m_valid(beat_job_valid),
      .m_ready(beat_go && beat_index_reg),
      .m_data (beat_job),
      .count  (beat_job_count)
  );

  reg ursp_valid_reg;
  reg ursp_cancel_reg;
  reg [DEST_W-1:0] ursp_dest_reg;
  reg udat_valid_reg;
  reg udat_beat_reg;
  reg [DEST_W-1:0] udat_dest_reg;

  always @(posedge clk) begin
    if (rst) begin
      ursp_valid_reg <= 1'b0;
      udat_valid_reg <= 1'b0;
      beat_index_reg <= 1'b0;
    end else begin
      ursp_valid_reg <= header_go;
      udat_valid_reg <= beat_go;
      if (beat_go) begin
        beat_index_reg <= !beat_index_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (header_go) begin
      ursp_cancel_reg <= commit_cancel;
      ursp_dest_reg   <= dest_reg[commit_pick];
    end
    if (beat_go) begin
      udat_beat_reg <= beat_index_reg;
      udat_dest_reg <= beat_job[DEST_W-1:0];
    end
  end

  assign m_ursp_valid = ursp_valid_reg;
  assign m_ursp_flit = {
    ursp_dest_reg[`HYL_ENTRY_W-1:0],
    ursp_dest_reg[DEST_W-1-:`HYL_SLICE_W],
    {`HYL_LINE_W{1'b0}},
    ursp_cancel_reg ? `HYL_URSP_IO_CANCEL : `HYL_URSP_IO_COMMIT
  };

  // The beat leaves straight from the SRAM output in the cycle after its read
  assign m_udat_valid = udat_valid_reg;
  assign m_udat_flit = {
    sram_rdata[`HYL_BEAT_W-1:0],
    udat_beat_reg,
    udat_dest_reg[`HYL_ENTRY_W-1:0],
    udat_dest_reg[DEST_W-1-:`HYL_SLICE_W],
    `HYL_UDAT_IO_WRITE
  };

  // ---------------------------------------------------------------------------
  // Slot rows, strobes above the data. A merge wins both ports.

  wire sram_we = merge_valid_reg || fill_write_valid;
  wire [ROW_W-1:0] sram_waddr = merge_valid_reg ? merge_row_reg : fill_write_index;
  wire [ROW_BITS-1:0] sram_wdata = merge_valid_reg ? {{BYTES{1'b1}}, merged} :
      {fill_write_strb, fill_write_data};
  wire sram_re = data_valid || beat_go;
  wire [ROW_W-1:0] sram_raddr = data_valid ? {data_slot, data_beat} :
      {beat_job[BEAT_JOB_W-1-:SLOT_W], beat_index_reg};

  hyl_sram_1r1w #(
      .DEPTH       (2 * SLOTS),
      .WIDTH       (ROW_BITS),
      .ADDR_W      (ROW_W),
      .READ_LATENCY(1)
  ) u_rows (
      .clk  (clk),
      .we   (sram_we),
      .waddr(sram_waddr),
      .wdata(sram_wdata),
      .re   (sram_re),
      .raddr(sram_raddr),
      .rdata(sram_rdata)
  );

  // ---------------------------------------------------------------------------
  // Slot state

  wire [SLOT_W-1:0] fill_slot = fill_write_index[ROW_W-1:1];
  wire fill_half = fill_write_index[0];
  wire [SLOT_W-1:0] merge_slot = merge_row_reg[ROW_W-1:1];
  wire merge_last = merge_valid_reg && merge_row_reg[0];

  always @(*) begin
    for (i = 0; i < SLOTS; i = i + 1) begin
      state_next[i] = state_reg[i];
      case (state_reg[i])
        S_FREE: begin
          if (slot_alloc_valid && (first_free == i[SLOT_W-1:0])) begin
            state_next[i] = S_FILL;
          end
        end
        S_FILL: begin
          if (fill_write_valid && fill_write_run_end && (fill_slot == i[SLOT_W-1:0])) begin
            state_next[i] = S_WAIT;
          end
        end
        S_WAIT: begin
          if (req_take && (issue_pick == i[SLOT_W-1:0])) begin
            state_next[i] = S_ISSUED;
          end
        end
        S_ISSUED: begin
          if (rsp_ready && (rsp_slot == i[SLOT_W-1:0])) begin
            state_next[i] = S_COMMIT;
          end else if (data_valid && (data_slot == i[SLOT_W-1:0])) begin
            state_next[i] = S_MERGE;
          end
        end
        S_MERGE: begin
          if (merge_last && (merge_slot == i[SLOT_W-1:0])) begin
            state_next[i] = S_COMMIT;
          end
        end
        S_COMMIT: begin
          if (header_go && (commit_pick == i[SLOT_W-1:0])) begin
            state_next[i] = S_DONE;
          end
        end
        S_DONE: begin
          if (rsp_done && (rsp_slot == i[SLOT_W-1:0])) begin
            state_next[i] = S_FREE;
          end
        end
        default: begin
          state_next[i] = S_FREE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      for (i = 0; i < SLOTS; i = i + 1) begin
        state_reg[i]   <= S_FREE;
        written_reg[i] <= 2'b00;
        full_reg[i]    <= 2'b00;
      end
      cancel_reg <= {SLOTS{1'b0}};
    end else begin
      for (i = 0; i < SLOTS; i = i + 1) begin
        state_reg[i] <= state_next[i];
        if (slot_alloc_valid && (first_free == i[SLOT_W-1:0])) begin
          written_reg[i] <= 2'b00;
          full_reg[i]    <= 2'b00;
          cancel_reg[i]  <= 1'b0;
        end
        if (fill_write_valid && (fill_slot == i[SLOT_W-1:0])) begin
          written_reg[i][fill_half] <= 1'b1;
          full_reg[i][fill_half]    <= &fill_write_strb;
        end
        if (rsp_ready && (rsp_slot == i[SLOT_W-1:0])) begin
          cancel_reg[i] <= rsp[`HYL_DRSP_ERR];
        end
        if (data_valid && (data_slot == i[SLOT_W-1:0])) begin
          cancel_reg[i] <= (data_beat && cancel_reg[i]) || data_err;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (slot_alloc_valid && (first_free == i[SLOT_W-1:0])) begin
        line_reg[i]  <= slot_alloc_line;
        burst_reg[i] <= slot_alloc_burst;
      end
      if (rsp_ready && (rsp_slot == i[SLOT_W-1:0])) begin
        dest_reg[i] <= {rsp[`HYL_DRSP_SLICE], rsp[`HYL_DRSP_ENTRY]};
      end
      if (data_valid && !data_beat && (data_slot == i[SLOT_W-1:0])) begin
        dest_reg[i] <= {data_flit[`HYL_DDAT_SLICE], data_flit[`HYL_DDAT_ENTRY]};
      end
    end
  end

  // Occupancy, list membership, the grant and the kind bits of the txid are
  // not needed here
  wire unused_ok = &{1'b0, beat_job_count, order_in_list, order_ids, rsp_txid[`HYL_TXID_W-1:SLOT_W],
      data_flit[`HYL_DDAT_GRANT], data_flit[`HYL_DDAT_TXID]};

endmodule
