`include "hyl_defs.vh"

// AXI4 master shared by four slices. Reads and writes are picked round-robin
// across the slices into two-entry queues, so every AXI output comes from
// flops and every ready toward a slice depends only on queue occupancy. R and
// B come back through registers with one valid flop per slice, set for the
// slice named in the top two ID bits. Every transfer is one 64-byte line in
// one beat.
module hyl_axi_mem_port (
    input wire clk,
    input wire rst,

    // Slice side, slice s in bits [s*W +: W]
    input  wire [             `HYL_SLICES_PER_PORT-1:0] s_slice_rd_valid,
    output wire [             `HYL_SLICES_PER_PORT-1:0] s_slice_rd_ready,
    input  wire [`HYL_SLICES_PER_PORT*`HYL_ENTRY_W-1:0] s_slice_rd_id,
    input  wire [ `HYL_SLICES_PER_PORT*`HYL_LINE_W-1:0] s_slice_rd_line,

    output wire [                `HYL_SLICES_PER_PORT-1:0] m_slice_rdata_valid,
    input  wire [                `HYL_SLICES_PER_PORT-1:0] m_slice_rdata_ready,
    output wire [   `HYL_SLICES_PER_PORT*`HYL_ENTRY_W-1:0] m_slice_rdata_id,
    output wire [`HYL_SLICES_PER_PORT*`HYL_MEM_DATA_W-1:0] m_slice_rdata,
    output wire [                `HYL_SLICES_PER_PORT-1:0] m_slice_rdata_err,

    input  wire [                `HYL_SLICES_PER_PORT-1:0] s_slice_wr_valid,
    output wire [                `HYL_SLICES_PER_PORT-1:0] s_slice_wr_ready,
    input  wire [              `HYL_SLICES_PER_PORT*5-1:0] s_slice_wr_id,
    input  wire [    `HYL_SLICES_PER_PORT*`HYL_LINE_W-1:0] s_slice_wr_line,
    input  wire [`HYL_SLICES_PER_PORT*`HYL_MEM_DATA_W-1:0] s_slice_wr_data,

    output wire [  `HYL_SLICES_PER_PORT-1:0] m_slice_wresp_valid,
    output wire [`HYL_SLICES_PER_PORT*5-1:0] m_slice_wresp_id,
    output wire [  `HYL_SLICES_PER_PORT-1:0] m_slice_wresp_err,

    // AXI4 master
    output wire                         m_mem_awvalid,
    input  wire                         m_mem_awready,
    output wire [    `HYL_MEM_ID_W-1:0] m_mem_awid,
    output wire [        `HYL_PA_W-1:0] m_mem_awaddr,
    output wire [                  7:0] m_mem_awlen,
    output wire [                  2:0] m_mem_awsize,
    output wire [                  1:0] m_mem_awburst,
    output wire [                  3:0] m_mem_awcache,
    output wire [                  2:0] m_mem_awprot,
    output wire                         m_mem_wvalid,
    input  wire                         m_mem_wready,
    output wire [  `HYL_MEM_DATA_W-1:0] m_mem_wdata,
    output wire [`HYL_MEM_DATA_W/8-1:0] m_mem_wstrb,
    output wire                         m_mem_wlast,
    input  wire                         m_mem_bvalid,
    output wire                         m_mem_bready,
    input  wire [    `HYL_MEM_ID_W-1:0] m_mem_bid,
    input  wire [                  1:0] m_mem_bresp,
    output wire                         m_mem_arvalid,
    input  wire                         m_mem_arready,
    output wire [    `HYL_MEM_ID_W-1:0] m_mem_arid,
    output wire [        `HYL_PA_W-1:0] m_mem_araddr,
    output wire [                  7:0] m_mem_arlen,
    output wire [                  2:0] m_mem_arsize,
    output wire [                  1:0] m_mem_arburst,
    output wire [                  3:0] m_mem_arcache,
    output wire [                  2:0] m_mem_arprot,
    input  wire                         m_mem_rvalid,
    output wire                         m_mem_rready,
    input  wire [    `HYL_MEM_ID_W-1:0] m_mem_rid,
    input  wire [  `HYL_MEM_DATA_W-1:0] m_mem_rdata,
    input  wire [                  1:0] m_mem_rresp,
    input  wire                         m_mem_rlast
);

  localparam SLICES = `HYL_SLICES_PER_PORT;
  localparam SLICE_SEL_W = 2;
  localparam ENTRY_W = `HYL_ENTRY_W;
  localparam PEND_W = 5;
  localparam LINE_W = `HYL_LINE_W;
  localparam DATA_W = `HYL_MEM_DATA_W;
  localparam ID_W = `HYL_MEM_ID_W;
  localparam OFFSET_W = `HYL_PA_W - `HYL_LINE_W;

  // Address queue entries are {slice, index, line}
  localparam ADDR_Q_W = SLICE_SEL_W + ENTRY_W + LINE_W;

  // Fixed transfer attributes
  localparam [7:0] AXI_LEN_ONE = 8'd0;
  localparam [2:0] AXI_SIZE_64B = 3'd6;
  localparam [1:0] AXI_BURST_INCR = 2'b01;
  localparam [3:0] AXI_CACHE = 4'b0011;
  localparam [2:0] AXI_PROT = 3'b000;

  integer s;

  // Read arbitration
  wire [SLICES-1:0] rd_grant;
  wire ar_in_ready;
  wire rd_fire = |(s_slice_rd_valid & s_slice_rd_ready);
  reg [SLICE_SEL_W-1:0] rd_sel;

  hyl_rr_arb #(
      .N(SLICES)
  ) u_rd_arb (
      .clk    (clk),
      .rst    (rst),
      .req    (s_slice_rd_valid),
      .advance(rd_fire),
      .grant  (rd_grant)
  );

  assign s_slice_rd_ready = rd_grant & {SLICES{ar_in_ready && !rst}};

  always @(*) begin
    rd_sel = {SLICE_SEL_W{1'b0}};
    for (s = 0; s < SLICES; s = s + 1) begin
      if (rd_grant[s]) begin
        rd_sel = s[SLICE_SEL_W-1:0];
      end
    end
  end

  // Read address queue
  wire ar_out_valid;
  wire [ADDR_Q_W-1:0] ar_out;
  wire [1:0] ar_count;

  hyl_fifo #(
      .DEPTH(2),
      .WIDTH(ADDR_Q_W)
  ) u_ar_queue (
      .clk(clk),
      .rst(rst),
      .s_valid(rd_fire),
      .s_ready(ar_in_ready),
      .s_data({
        rd_sel, s_slice_rd_id[rd_sel*ENTRY_W+:ENTRY_W], s_slice_rd_line[rd_sel*LINE_W+:LINE_W]
      }),
      .m_valid(ar_out_valid),
      .m_ready(m_mem_arready && !rst),
      .m_data(ar_out),
      .count(ar_count)
  );

  assign m_mem_arvalid = ar_out_valid && !rst;
  assign m_mem_arid = ar_out[ADDR_Q_W-1-:ID_W];
  assign m_mem_araddr = {ar_out[LINE_W-1:0], {OFFSET_W{1'b0}}};
  assign m_mem_arlen = AXI_LEN_ONE;
  assign m_mem_arsize = AXI_SIZE_64B;
  assign m_mem_arburst = AXI_BURST_INCR;
  assign m_mem_arcache = AXI_CACHE;
  assign m_mem_arprot = AXI_PROT;

  // Write arbitration, address and data enter together
  wire [SLICES-1:0] wr_grant;
  wire aw_in_ready;
  wire w_in_ready;
  wire wr_fire = |(s_slice_wr_valid & s_slice_wr_ready);
  reg [SLICE_SEL_W-1:0] wr_sel;

  hyl_rr_arb #(
      .N(SLICES)
  ) u_wr_arb (
      .clk    (clk),
      .rst    (rst),
      .req    (s_slice_wr_valid),
      .advance(wr_fire),
      .grant  (wr_grant)
  );

  assign s_slice_wr_ready = wr_grant & {SLICES{aw_in_ready && w_in_ready && !rst}};

  always @(*) begin
    wr_sel = {SLICE_SEL_W{1'b0}};
    for (s = 0; s < SLICES; s = s + 1) begin
      if (wr_grant[s]) begin
        wr_sel = s[SLICE_SEL_W-1:0];
      end
    end
  end

  // Write address queue
  wire aw_out_valid;
  wire [ADDR_Q_W-1:0] aw_out;
  wire [1:0] aw_count;

  hyl_fifo #(
      .DEPTH(2),
      .WIDTH(ADDR_Q_W)
  ) u_aw_queue (
      .clk(clk),
      .rst(rst),
      .s_valid(wr_fire),
      .s_ready(aw_in_ready),
      .s_data({
        wr_sel, s_slice_wr_id[wr_sel*PEND_W+:PEND_W], s_slice_wr_line[wr_sel*LINE_W+:LINE_W]
      }),
      .m_valid(aw_out_valid),
      .m_ready(m_mem_awready && !rst),
      .m_data(aw_out),
      .count(aw_count)
  );

  assign m_mem_awvalid = aw_out_valid && !rst;
  assign m_mem_awid = aw_out[ADDR_Q_W-1-:ID_W];
  assign m_mem_awaddr = {aw_out[LINE_W-1:0], {OFFSET_W{1'b0}}};
  assign m_mem_awlen = AXI_LEN_ONE;
  assign m_mem_awsize = AXI_SIZE_64B;
  assign m_mem_awburst = AXI_BURST_INCR;
  assign m_mem_awcache = AXI_CACHE;
  assign m_mem_awprot = AXI_PROT;

  // Write data queue
  wire w_out_valid;
  wire [1:0] w_count;

  hyl_fifo #(
      .DEPTH(2),
      .WIDTH(DATA_W)
  ) u_w_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(wr_fire),
      .s_ready(w_in_ready),
      .s_data (s_slice_wr_data[wr_sel*DATA_W+:DATA_W]),
      .m_valid(w_out_valid),
      .m_ready(m_mem_wready && !rst),
      .m_data (m_mem_wdata),
      .count  (w_count)
  );

  assign m_mem_wvalid = w_out_valid && !rst;
  assign m_mem_wstrb  = {(DATA_W / 8) {1'b1}};
  assign m_mem_wlast  = 1'b1;

  // Read data. Every slice output comes straight from a register, with one
  // skid entry behind it, because the slice writes the data into its buffer
  // RAM in the same cycle. The slice registers the ID and error before any
  // decode, so the ID register drives only four slices' flops and RAM
  // addresses. SLVERR and DECERR both set RRESP[1].
  reg [SLICES-1:0] r_valid_reg;
  reg [ENTRY_W-1:0] r_id_reg;
  reg r_err_reg;
  reg [DATA_W-1:0] r_data_reg;
  reg r_skid_valid_reg;
  reg [ID_W-1:0] r_skid_id_reg;
  reg r_skid_err_reg;
  reg [DATA_W-1:0] r_skid_data_reg;

  wire r_in_take = m_mem_rvalid && m_mem_rready;
  wire r_out_free = !(|(r_valid_reg & ~m_slice_rdata_ready));
  wire r_load = r_out_free && (r_skid_valid_reg || r_in_take);
  wire [ID_W-1:0] r_load_id = r_skid_valid_reg ? r_skid_id_reg : m_mem_rid;
  wire [SLICE_SEL_W-1:0] r_load_slice = r_load_id[ID_W-1-:SLICE_SEL_W];

  assign m_mem_rready = !r_skid_valid_reg && !rst;

  always @(posedge clk) begin
    if (rst) begin
      r_valid_reg      <= {SLICES{1'b0}};
      r_skid_valid_reg <= 1'b0;
    end else begin
      if (r_out_free) begin
        for (s = 0; s < SLICES; s = s + 1) begin
          r_valid_reg[s] <= r_load && (r_load_slice == s[SLICE_SEL_W-1:0]);
        end
        r_skid_valid_reg <= 1'b0;
      end else if (r_in_take) begin
        r_skid_valid_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (r_load) begin
      r_id_reg   <= r_load_id[ENTRY_W-1:0];
      r_err_reg  <= r_skid_valid_reg ? r_skid_err_reg : m_mem_rresp[1];
      r_data_reg <= r_skid_valid_reg ? r_skid_data_reg : m_mem_rdata;
    end
    if (!r_out_free && r_in_take) begin
      r_skid_id_reg   <= m_mem_rid;
      r_skid_err_reg  <= m_mem_rresp[1];
      r_skid_data_reg <= m_mem_rdata;
    end
  end

  // Write responses, always accepted because the slices always accept
  reg [SLICES-1:0] b_valid_reg;
  reg [PEND_W-1:0] b_id_reg;
  reg b_err_reg;

  assign m_mem_bready = !rst;

  always @(posedge clk) begin
    if (rst) begin
      b_valid_reg <= {SLICES{1'b0}};
    end else begin
      for (s = 0; s < SLICES; s = s + 1) begin
        b_valid_reg[s] <= m_mem_bvalid && (m_mem_bid[ID_W-1-:SLICE_SEL_W] == s[SLICE_SEL_W-1:0]);
      end
    end
  end

  always @(posedge clk) begin
    b_id_reg  <= m_mem_bid[PEND_W-1:0];
    b_err_reg <= m_mem_bresp[1];
  end

  // Outputs per slice
  genvar g;
  generate
    for (g = 0; g < SLICES; g = g + 1) begin : g_route
      assign m_slice_rdata_valid[g] = r_valid_reg[g];
      assign m_slice_rdata_id[g*ENTRY_W+:ENTRY_W] = r_id_reg;
      assign m_slice_rdata[g*DATA_W+:DATA_W] = r_data_reg;
      assign m_slice_rdata_err[g] = r_err_reg;

      assign m_slice_wresp_valid[g] = b_valid_reg[g];
      assign m_slice_wresp_id[g*PEND_W+:PEND_W] = b_id_reg;
      assign m_slice_wresp_err[g] = b_err_reg;
    end
  endgenerate

  wire unused_ok = &{1'b0, m_mem_rlast, m_mem_rresp[0], m_mem_bresp[0], ar_count, aw_count, w_count};

endmodule
