`include "hyl_defs.vh"

// Read half of the I/O bridge. Accepted bursts are split into line reads that
// take the slots of a 16-entry ring in order, so every line read, and every R
// beat, leaves in the order the bursts were accepted. The home's data beats
// land in an SRAM row per slot and half line, and the R walker replays each
// burst beat by beat from there. CompAck goes out once both beats are in.
module hyl_io_read (
    input wire clk,
    input wire rst,
    input wire link_up,

    // AXI4 read channels
    input  wire                      s_io_arvalid,
    output wire                      s_io_arready,
    input  wire [  `HYL_IO_ID_W-1:0] s_io_arid,
    input  wire [     `HYL_PA_W-1:0] s_io_araddr,
    input  wire [               7:0] s_io_arlen,
    input  wire [               2:0] s_io_arsize,
    input  wire [               1:0] s_io_arburst,
    output wire                      s_io_rvalid,
    input  wire                      s_io_rready,
    output wire [  `HYL_IO_ID_W-1:0] s_io_rid,
    output wire [`HYL_IO_DATA_W-1:0] s_io_rdata,
    output wire [               1:0] s_io_rresp,
    output wire                      s_io_rlast,

    // Line reads toward the request channel
    output wire                   req_valid,
    output wire [`HYL_LINE_W-1:0] req_line,
    output wire [`HYL_TXID_W-1:0] req_txid,
    input  wire                   req_take,

    // Read data for the ring
    input wire                   data_valid,
    input wire [`HYL_DDAT_W-1:0] data_flit,

    // CompAck on the snoop-response channel
    output wire                   m_srsp_valid,
    output wire [`HYL_SRSP_W-1:0] m_srsp_flit,
    input  wire                   m_srsp_credit
);

  localparam SLOTS = 16;
  localparam SLOT_W = 4;
  localparam ROW_W = SLOT_W + 1;
  localparam BURSTS = 16;
  localparam OPS_W = 8;
  localparam DEST_W = `HYL_SLICE_W + `HYL_ENTRY_W;
  localparam SRSP_CREDIT_W = 3;
  localparam AR_W = `HYL_PA_W + 8 + 3 + 2;
  localparam INFO_W = `HYL_IO_ID_W + 12 + 8 + 3 + 2;
  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;

  integer            i;

  // ---------------------------------------------------------------------------
  // Address channel

  wire               ar_in_ready;
  wire               ar_head_valid;
  wire    [AR_W-1:0] ar_head;
  wire               ar_pop;
  wire    [     1:0] ar_count;
  wire               info_in_ready;
  wire               bursts_room;

  // Both queues take the burst in the cycle it is accepted
  assign s_io_arready = link_up && ar_in_ready && info_in_ready && bursts_room && !rst;

  hyl_fifo #(
      .DEPTH(2),
      .WIDTH(AR_W)
  ) u_ar_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_io_arvalid && s_io_arready),
      .s_ready(ar_in_ready),
      .s_data ({s_io_araddr, s_io_arlen, s_io_arsize, s_io_arburst}),
      .m_valid(ar_head_valid),
      .m_ready(ar_pop),
      .m_data (ar_head),
      .count  (ar_count)
  );

  wire [`HYL_PA_W-1:0] ar_addr = ar_head[13+:`HYL_PA_W];
  wire [          7:0] ar_len = ar_head[5+:8];
  wire [          2:0] ar_size = ar_head[2+:3];
  wire [          1:0] ar_burst = ar_head[0+:2];
  wire                 ar_err;
  wire [         11:0] ar_mask;

  hyl_io_burst_decode u_ar_decode (
      .len      (ar_len),
      .size     (ar_size),
      .burst    (ar_burst),
      .addr     (ar_addr[11:0]),
      .err      (ar_err),
      .step_mask(ar_mask)
  );

  // Line count less one. An INCR burst spans from its aligned start to the
  // start of its last beat. A WRAP burst over more than one line visits each
  // line of its container, and its first line twice when it starts inside it.
  wire [5:0] ar_size_low = (6'd1 << ar_size) - 6'd1;
  wire [13:0] ar_span = {8'd0, ar_addr[5:0] & ~ar_size_low} + ({6'd0, ar_len} << ar_size);
  wire ar_is_wrap = (ar_mask != 12'hfff);
  wire ar_multi_line = (ar_mask[11:6] != 6'd0);
  reg [OPS_W-1:0] ar_ops_less_one;

  always @(*) begin
    if (!ar_is_wrap) begin
      ar_ops_less_one = ar_span[13:6];
    end else if (!ar_multi_line) begin
      ar_ops_less_one = {OPS_W{1'b0}};
    end else begin
      ar_ops_less_one = {5'd0, ar_mask[8:6]} + {7'd0, (ar_addr[5:0] != 6'd0)};
    end
  end

  // ---------------------------------------------------------------------------
  // Issue walker: one line read per cycle into the ring

  reg issue_valid_reg;
  reg [`HYL_LINE_W-1:0] issue_line_reg;
  reg [OPS_W-1:0] issue_left_reg;
  reg [5:0] issue_line_mask_reg;
  reg [SLOT_W-1:0] tail_reg;

  reg [SLOTS-1:0] busy_reg;
  reg [SLOTS-1:0] filled_reg;
  reg [SLOTS-1:0] err_reg;
  reg [SLOTS-1:0] ack_reg;
  reg [DEST_W-1:0] dest_reg[0:SLOTS-1];

  wire tail_open = !busy_reg[tail_reg] && !ack_reg[tail_reg];
  wire issue_done = req_take && (issue_left_reg == {OPS_W{1'b0}});
  wire issue_load = (!issue_valid_reg || issue_done) && ar_head_valid;
  wire [5:0] issue_line_step = issue_line_reg[5:0] + 6'd1;

  assign ar_pop    = issue_load;
  assign req_valid = issue_valid_reg && tail_open;
  assign req_line  = issue_line_reg;
  assign req_txid  = {2'b00, tail_reg};

  always @(posedge clk) begin
    if (rst) begin
      issue_valid_reg <= 1'b0;
      tail_reg        <= {SLOT_W{1'b0}};
    end else begin
      if (issue_load) begin
        issue_valid_reg <= !ar_err;
      end else if (issue_done) begin
        issue_valid_reg <= 1'b0;
      end
      if (req_take) begin
        tail_reg <= tail_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (issue_load) begin
      issue_line_reg      <= ar_addr[`HYL_PA_W-1:6];
      issue_left_reg      <= ar_ops_less_one;
      issue_line_mask_reg <= ar_mask[11:6];
    end else if (req_take) begin
      issue_line_reg[5:0] <= (issue_line_reg[5:0] & ~issue_line_mask_reg) |
          (issue_line_step & issue_line_mask_reg);
      issue_left_reg <= issue_left_reg - 1'b1;
    end
  end

  // Bursts waiting for their R beats
  wire              info_valid;
  wire [INFO_W-1:0] info_head;
  wire              info_pop;
  wire [       3:0] info_count;

  // The R walker holds the oldest burst, so the queue needs one entry less
  hyl_fifo #(
      .DEPTH(BURSTS - 1),
      .WIDTH(INFO_W)
  ) u_info_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_io_arvalid && s_io_arready),
      .s_ready(info_in_ready),
      .s_data ({s_io_arid, s_io_araddr[11:0], s_io_arlen, s_io_arsize, s_io_arburst}),
      .m_valid(info_valid),
      .m_ready(info_pop),
      .m_data (info_head),
      .count  (info_count)
  );

  // ---------------------------------------------------------------------------
  // Read data into the ring

  wire [      SLOT_W-1:0] data_slot = data_flit[SLOT_W-1:0];
  wire                    data_beat = data_flit[`HYL_DDAT_BEAT];
  wire                    data_last = data_valid && data_beat;
  wire [       ROW_W-1:0] data_row = {data_slot, data_beat};

  // R walker
  reg                     walk_valid_reg;
  reg  [            11:0] walk_addr_reg;
  reg  [             7:0] walk_left_reg;
  reg  [             2:0] walk_size_reg;
  reg  [            11:0] walk_mask_reg;
  reg  [`HYL_IO_ID_W-1:0] walk_id_reg;
  reg                     walk_err_reg;
  reg  [      SLOT_W-1:0] head_reg;
  wire [            11:0] walk_next_addr;

  reg                     r_valid_reg;
  reg  [`HYL_IO_ID_W-1:0] r_id_reg;
  reg                     r_err_reg;
  reg                     r_last_reg;

  wire                    r_free = !r_valid_reg || s_io_rready;
  wire                    walk_ready = walk_valid_reg && (walk_err_reg || filled_reg[head_reg]);
  wire                    walk_go = walk_ready && r_free;
  wire                    walk_last = (walk_left_reg == 8'd0);
  wire                    walk_run_end = walk_last || (walk_next_addr[11:6] != walk_addr_reg[11:6]);
  wire                    walk_free = walk_go && walk_run_end && !walk_err_reg;
  wire                    walk_load = (!walk_valid_reg || (walk_go && walk_last)) && info_valid;

  // A burst waits until its RLAST is taken, so the R register counts too
  wire [             4:0] bursts_waiting = {1'b0, info_count} + {4'd0, walk_valid_reg} +
      {4'd0, r_valid_reg && r_last_reg};
  assign bursts_room = (bursts_waiting < BURSTS);

  // CompAck pick
  wire                    ack_go;
  wire [       SLOTS-1:0] ack_grant;
  reg  [      DEST_W-1:0] ack_dest;

  // Slot state
  always @(posedge clk) begin
    if (rst) begin
      busy_reg   <= {SLOTS{1'b0}};
      filled_reg <= {SLOTS{1'b0}};
      err_reg    <= {SLOTS{1'b0}};
      ack_reg    <= {SLOTS{1'b0}};
    end else begin
      for (i = 0; i < SLOTS; i = i + 1) begin
        if (req_take && (tail_reg == i[SLOT_W-1:0])) begin
          busy_reg[i] <= 1'b1;
          err_reg[i]  <= 1'b0;
        end else if (walk_free && (head_reg == i[SLOT_W-1:0])) begin
          busy_reg[i]   <= 1'b0;
          filled_reg[i] <= 1'b0;
        end else if (data_valid && (data_slot == i[SLOT_W-1:0])) begin
          err_reg[i] <= err_reg[i] || data_flit[`HYL_DDAT_ERR];
          if (data_beat) begin
            filled_reg[i] <= 1'b1;
          end
        end
        if (data_last && (data_slot == i[SLOT_W-1:0])) begin
          ack_reg[i] <= 1'b1;
        end else if (ack_go && ack_grant[i]) begin
          ack_reg[i] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (data_last) begin
      dest_reg[data_slot] <= {data_flit[`HYL_DDAT_SLICE], data_flit[`HYL_DDAT_ENTRY]};
    end
  end

  // ---------------------------------------------------------------------------
  // Line data, one row per slot and half line

  wire                   walk_read = walk_go && !walk_err_reg;
  wire [      ROW_W-1:0] walk_row = {head_reg, walk_addr_reg[5]};
  wire [`HYL_BEAT_W-1:0] sram_rdata;

  hyl_sram_1r1w #(
      .DEPTH       (2 * SLOTS),
      .WIDTH       (`HYL_BEAT_W),
      .ADDR_W      (ROW_W),
      .READ_LATENCY(1)
  ) u_data (
      .clk  (clk),
      .we   (data_valid),
      .waddr(data_row),
      .wdata(data_flit[`HYL_DDAT_DATA]),
      .re   (walk_read),
      .raddr(walk_row),
      .rdata(sram_rdata)
  );

  // ---------------------------------------------------------------------------
  // R walker: one beat per cycle in burst order

  wire [`HYL_IO_ID_W-1:0] info_id = info_head[INFO_W-1-:`HYL_IO_ID_W];
  wire [            11:0] info_addr = info_head[13+:12];
  wire [             7:0] info_len = info_head[5+:8];
  wire [             2:0] info_size = info_head[2+:3];
  wire [             1:0] info_burst = info_head[0+:2];
  wire                    info_err;
  wire [            11:0] info_mask;

  assign info_pop = walk_load;

  hyl_io_burst_decode u_info_decode (
      .len      (info_len),
      .size     (info_size),
      .burst    (info_burst),
      .addr     (info_addr),
      .err      (info_err),
      .step_mask(info_mask)
  );

  hyl_io_addr_next u_walk_next (
      .size     (walk_size_reg),
      .step_mask(walk_mask_reg),
      .addr     (walk_addr_reg),
      .next_addr(walk_next_addr)
  );

  always @(posedge clk) begin
    if (rst) begin
      walk_valid_reg <= 1'b0;
      head_reg       <= {SLOT_W{1'b0}};
      r_valid_reg    <= 1'b0;
    end else begin
      if (walk_load) begin
        walk_valid_reg <= 1'b1;
      end else if (walk_go && walk_last) begin
        walk_valid_reg <= 1'b0;
      end
      if (walk_free) begin
        head_reg <= head_reg + 1'b1;
      end
      if (walk_go) begin
        r_valid_reg <= 1'b1;
      end else if (s_io_rready) begin
        r_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (walk_load) begin
      walk_addr_reg <= info_addr;
      walk_left_reg <= info_len;
      walk_size_reg <= info_size;
      walk_mask_reg <= info_mask;
      walk_id_reg   <= info_id;
      walk_err_reg  <= info_err;
    end else if (walk_go) begin
      walk_addr_reg <= walk_next_addr;
      walk_left_reg <= walk_left_reg - 1'b1;
    end
    if (walk_go) begin
      r_id_reg   <= walk_id_reg;
      r_err_reg  <= walk_err_reg || err_reg[head_reg];
      r_last_reg <= walk_last;
    end
  end

  // The SRAM holds its output until the next read, which waits for R to move
  assign s_io_rvalid = r_valid_reg && !rst;
  assign s_io_rid    = r_id_reg;
  assign s_io_rdata  = r_err_reg ? {`HYL_IO_DATA_W{1'b0}} : sram_rdata;
  assign s_io_rresp  = r_err_reg ? RESP_SLVERR : RESP_OKAY;
  assign s_io_rlast  = r_last_reg;

  // ---------------------------------------------------------------------------
  // CompAck

  wire srsp_credit_ok;
  reg srsp_valid_reg;
  reg [DEST_W-1:0] srsp_dest_reg;

  assign ack_go = (|ack_reg) && srsp_credit_ok;

  hyl_rr_arb #(
      .N(SLOTS)
  ) u_ack_arb (
      .clk    (clk),
      .rst    (rst),
      .req    (ack_reg),
      .advance(ack_go),
      .grant  (ack_grant)
  );

  always @(*) begin
    ack_dest = {DEST_W{1'b0}};
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (ack_grant[i]) begin
        ack_dest = ack_dest | dest_reg[i];
      end
    end
  end

  hyl_io_credit #(
      .COUNT_W(SRSP_CREDIT_W)
  ) u_srsp_credit (
      .clk      (clk),
      .rst      (rst),
      .credit   (m_srsp_credit),
      .take     (ack_go),
      .available(srsp_credit_ok)
  );

  always @(posedge clk) begin
    if (rst) begin
      srsp_valid_reg <= 1'b0;
    end else begin
      srsp_valid_reg <= ack_go;
    end
  end

  always @(posedge clk) begin
    if (ack_go) begin
      srsp_dest_reg <= ack_dest;
    end
  end

  assign m_srsp_valid = srsp_valid_reg;
  assign m_srsp_flit = {
    1'b0,
    1'b0,
    `HYL_FINAL_I,
    srsp_dest_reg[`HYL_ENTRY_W-1:0],
    srsp_dest_reg[DEST_W-1-:`HYL_SLICE_W],
    `HYL_SRSP_COMP_ACK
  };

  // Occupancy, the grant and the kind bits of the txid are not needed here
  wire unused_ok = &{1'b0, ar_count, ar_span[5:0], data_flit[`HYL_DDAT_GRANT],
      data_flit[`HYL_DDAT_TXID]};

endmodule
