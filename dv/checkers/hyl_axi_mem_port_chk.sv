// Bound checker for hyl_axi_mem_port
`include "hyl_defs.vh"

module hyl_axi_mem_port_chk (
    input logic                                         clk,
    input logic                                         rst,
    input logic [             `HYL_SLICES_PER_PORT-1:0] s_slice_rd_valid,
    input logic [             `HYL_SLICES_PER_PORT-1:0] s_slice_rd_ready,
    input logic [`HYL_SLICES_PER_PORT*`HYL_ENTRY_W-1:0] s_slice_rd_id,
    input logic [ `HYL_SLICES_PER_PORT*`HYL_LINE_W-1:0] s_slice_rd_line,
    input logic [             `HYL_SLICES_PER_PORT-1:0] m_slice_rdata_valid,
    input logic [             `HYL_SLICES_PER_PORT-1:0] m_slice_rdata_ready,
    input logic [             `HYL_SLICES_PER_PORT-1:0] s_slice_wr_valid,
    input logic [             `HYL_SLICES_PER_PORT-1:0] s_slice_wr_ready,
    input logic [             `HYL_SLICES_PER_PORT-1:0] m_slice_wresp_valid,
    input logic                                         m_mem_awvalid,
    input logic                                         m_mem_awready,
    input logic [                    `HYL_MEM_ID_W-1:0] m_mem_awid,
    input logic [                        `HYL_PA_W-1:0] m_mem_awaddr,
    input logic [                                  7:0] m_mem_awlen,
    input logic [                                  2:0] m_mem_awsize,
    input logic [                                  1:0] m_mem_awburst,
    input logic [                                  3:0] m_mem_awcache,
    input logic [                                  2:0] m_mem_awprot,
    input logic                                         m_mem_wvalid,
    input logic                                         m_mem_wready,
    input logic [                  `HYL_MEM_DATA_W-1:0] m_mem_wdata,
    input logic [                `HYL_MEM_DATA_W/8-1:0] m_mem_wstrb,
    input logic                                         m_mem_wlast,
    input logic                                         m_mem_bvalid,
    input logic                                         m_mem_bready,
    input logic [                    `HYL_MEM_ID_W-1:0] m_mem_bid,
    input logic [                                  1:0] m_mem_bresp,
    input logic                                         m_mem_arvalid,
    input logic                                         m_mem_arready,
    input logic [                    `HYL_MEM_ID_W-1:0] m_mem_arid,
    input logic [                        `HYL_PA_W-1:0] m_mem_araddr,
    input logic [                                  7:0] m_mem_arlen,
    input logic [                                  2:0] m_mem_arsize,
    input logic [                                  1:0] m_mem_arburst,
    input logic [                                  3:0] m_mem_arcache,
    input logic [                                  2:0] m_mem_arprot,
    input logic                                         m_mem_rvalid,
    input logic                                         m_mem_rready,
    input logic [                    `HYL_MEM_ID_W-1:0] m_mem_rid,
    input logic [                  `HYL_MEM_DATA_W-1:0] m_mem_rdata,
    input logic [                                  1:0] m_mem_rresp,
    input logic                                         m_mem_rlast
);

  localparam int SLICES = `HYL_SLICES_PER_PORT;
  localparam int IDS = 1 << `HYL_MEM_ID_W;
  localparam int PER_SLICE = IDS / SLICES;
  localparam int MAX_READS = `HYL_MAX_MEM_READS;
  localparam int PEND = `HYL_PEND_WRITES;

  wire ar_take = m_mem_arvalid && m_mem_arready;
  wire aw_take = m_mem_awvalid && m_mem_awready;
  wire r_take = m_mem_rvalid && m_mem_rready;
  wire b_take = m_mem_bvalid && m_mem_bready;

  // Quiet in reset
  a_quiet_in_reset :
  assert property (@(posedge clk)
      rst |-> !m_mem_arvalid && !m_mem_awvalid && !m_mem_wvalid && !m_mem_rready && !m_mem_bready)
  else $error("hyl_axi_mem_port: AXI valid or ready high in reset");

  // Master channels hold until taken
  a_ar_stable :
  assert property (@(posedge clk) disable iff (rst)
      !rst && m_mem_arvalid && !m_mem_arready |=> m_mem_arvalid && $stable(
      {m_mem_arid, m_mem_araddr, m_mem_arlen, m_mem_arsize, m_mem_arburst, m_mem_arcache, m_mem_arprot}
  ))
  else $error("hyl_axi_mem_port: AR changed before it was taken");

  a_aw_stable :
  assert property (@(posedge clk) disable iff (rst)
      !rst && m_mem_awvalid && !m_mem_awready |=> m_mem_awvalid && $stable(
      {m_mem_awid, m_mem_awaddr, m_mem_awlen, m_mem_awsize, m_mem_awburst, m_mem_awcache, m_mem_awprot}
  ))
  else $error("hyl_axi_mem_port: AW changed before it was taken");

  a_w_stable :
  assert property (@(posedge clk) disable iff (rst)
      !rst && m_mem_wvalid && !m_mem_wready |=> m_mem_wvalid && $stable(
      {m_mem_wdata, m_mem_wstrb, m_mem_wlast}
  ))
  else $error("hyl_axi_mem_port: W changed before it was taken");

  // The memory's side, checked so a bad model shows up as such
  a_r_stable :
  assert property (@(posedge clk) disable iff (rst)
      !rst && m_mem_rvalid && !m_mem_rready |=> m_mem_rvalid && $stable(
      {m_mem_rid, m_mem_rdata, m_mem_rresp, m_mem_rlast}
  ))
  else $error("hyl_axi_mem_port: the memory changed R before it was taken");

  a_b_stable :
  assert property (@(posedge clk) disable iff (rst)
      !rst && m_mem_bvalid && !m_mem_bready |=> m_mem_bvalid && $stable(
      {m_mem_bid, m_mem_bresp}
  ))
  else $error("hyl_axi_mem_port: the memory changed B before it was taken");

  a_r_last :
  assert property (@(posedge clk) disable iff (rst) m_mem_rvalid |-> m_mem_rlast)
  else $error("hyl_axi_mem_port: R beat without RLAST for a one-beat read");

  // One line per beat
  a_ar_form :
  assert property (@(posedge clk) disable iff (rst)
      m_mem_arvalid |-> m_mem_arlen == 8'd0 && m_mem_arsize == 3'd6 && m_mem_arburst == 2'b01 &&
      m_mem_araddr[5:0] == 6'd0)
  else $error("hyl_axi_mem_port: AR is not one aligned 64-byte beat");

  a_aw_form :
  assert property (@(posedge clk) disable iff (rst)
      m_mem_awvalid |-> m_mem_awlen == 8'd0 && m_mem_awsize == 3'd6 && m_mem_awburst == 2'b01 &&
      m_mem_awaddr[5:0] == 6'd0)
  else $error("hyl_axi_mem_port: AW is not one aligned 64-byte beat");

  a_w_form :
  assert property (@(posedge clk) disable iff (rst) m_mem_wvalid |-> m_mem_wlast && &m_mem_wstrb)
  else $error("hyl_axi_mem_port: W is not one full beat");

  // Slice side
  a_one_read_taken :
  assert property (@(posedge clk) disable iff (rst) $onehot0(s_slice_rd_ready))
  else $error("hyl_axi_mem_port: two slice reads taken in one cycle");

  a_one_write_taken :
  assert property (@(posedge clk) disable iff (rst) $onehot0(s_slice_wr_ready))
  else $error("hyl_axi_mem_port: two slice writes taken in one cycle");

  a_one_rdata :
  assert property (@(posedge clk) disable iff (rst) $onehot0(m_slice_rdata_valid))
  else $error("hyl_axi_mem_port: read data to two slices");

  a_one_wresp :
  assert property (@(posedge clk) disable iff (rst) $onehot0(m_slice_wresp_valid))
  else $error("hyl_axi_mem_port: write response to two slices");

  genvar g;
  generate
    for (g = 0; g < SLICES; g = g + 1) begin : g_slice
      a_slice_rd_stable :
      assert property (@(posedge clk) disable iff (rst)
          !rst && s_slice_rd_valid[g] && !s_slice_rd_ready[g] |=> s_slice_rd_valid[g] && $stable(
          {s_slice_rd_id[g*`HYL_ENTRY_W+:`HYL_ENTRY_W], s_slice_rd_line[g*`HYL_LINE_W+:`HYL_LINE_W]}
      ))
      else $error("hyl_axi_mem_port: slice %0d read changed before it was taken", g);
    end
  endgenerate

  // Outstanding IDs: each at most once, and within the slice limits
  logic [IDS-1:0] read_busy;
  logic [IDS-1:0] write_busy;
  int reads_of[SLICES];
  int writes_of[SLICES];

  always_comb begin
    for (int s = 0; s < SLICES; s++) begin
      reads_of[s]  = $countones(read_busy[s*PER_SLICE+:PER_SLICE]);
      writes_of[s] = $countones(write_busy[s*PER_SLICE+:PER_SLICE]);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      read_busy  <= '0;
      write_busy <= '0;
    end else begin
      if (ar_take) read_busy[m_mem_arid] <= 1'b1;
      if (r_take) read_busy[m_mem_rid] <= 1'b0;
      if (aw_take) write_busy[m_mem_awid] <= 1'b1;
      if (b_take) write_busy[m_mem_bid] <= 1'b0;
    end
  end

  a_read_id_free :
  assert property (@(posedge clk) disable iff (rst) ar_take |-> !read_busy[m_mem_arid])
  else $error("hyl_axi_mem_port: read ID %h reused while outstanding", m_mem_arid);

  a_write_id_free :
  assert property (@(posedge clk) disable iff (rst)
      aw_take |-> !write_busy[m_mem_awid] && int'(m_mem_awid[4:0]) < PEND)
  else $error("hyl_axi_mem_port: write ID %h reused or out of range", m_mem_awid);

  a_read_known :
  assert property (@(posedge clk) disable iff (rst) r_take |-> read_busy[m_mem_rid])
  else $error("hyl_axi_mem_port: R for read ID %h that is not outstanding", m_mem_rid);

  a_write_known :
  assert property (@(posedge clk) disable iff (rst) b_take |-> write_busy[m_mem_bid])
  else $error("hyl_axi_mem_port: B for write ID %h that is not outstanding", m_mem_bid);

  generate
    for (g = 0; g < SLICES; g = g + 1) begin : g_limit
      a_reads_limit :
      assert property (@(posedge clk) disable iff (rst) reads_of[g] <= MAX_READS)
      else $error("hyl_axi_mem_port: slice %0d has %0d reads outstanding", g, reads_of[g]);

      a_writes_limit :
      assert property (@(posedge clk) disable iff (rst) writes_of[g] <= PEND)
      else $error("hyl_axi_mem_port: slice %0d has %0d writes outstanding", g, writes_of[g]);
    end
  endgenerate

endmodule

bind hyl_axi_mem_port hyl_axi_mem_port_chk u_hyl_axi_mem_port_chk (
    .clk                (clk),
    .rst                (rst),
    .s_slice_rd_valid   (s_slice_rd_valid),
    .s_slice_rd_ready   (s_slice_rd_ready),
    .s_slice_rd_id      (s_slice_rd_id),
    .s_slice_rd_line    (s_slice_rd_line),
    .m_slice_rdata_valid(m_slice_rdata_valid),
    .m_slice_rdata_ready(m_slice_rdata_ready),
    .s_slice_wr_valid   (s_slice_wr_valid),
    .s_slice_wr_ready   (s_slice_wr_ready),
    .m_slice_wresp_valid(m_slice_wresp_valid),
    .m_mem_awvalid      (m_mem_awvalid),
    .m_mem_awready      (m_mem_awready),
    .m_mem_awid         (m_mem_awid),
    .m_mem_awaddr       (m_mem_awaddr),
    .m_mem_awlen        (m_mem_awlen),
    .m_mem_awsize       (m_mem_awsize),
    .m_mem_awburst      (m_mem_awburst),
    .m_mem_awcache      (m_mem_awcache),
    .m_mem_awprot       (m_mem_awprot),
    .m_mem_wvalid       (m_mem_wvalid),
    .m_mem_wready       (m_mem_wready),
    .m_mem_wdata        (m_mem_wdata),
    .m_mem_wstrb        (m_mem_wstrb),
    .m_mem_wlast        (m_mem_wlast),
    .m_mem_bvalid       (m_mem_bvalid),
    .m_mem_bready       (m_mem_bready),
    .m_mem_bid          (m_mem_bid),
    .m_mem_bresp        (m_mem_bresp),
    .m_mem_arvalid      (m_mem_arvalid),
    .m_mem_arready      (m_mem_arready),
    .m_mem_arid         (m_mem_arid),
    .m_mem_araddr       (m_mem_araddr),
    .m_mem_arlen        (m_mem_arlen),
    .m_mem_arsize       (m_mem_arsize),
    .m_mem_arburst      (m_mem_arburst),
    .m_mem_arcache      (m_mem_arcache),
    .m_mem_arprot       (m_mem_arprot),
    .m_mem_rvalid       (m_mem_rvalid),
    .m_mem_rready       (m_mem_rready),
    .m_mem_rid          (m_mem_rid),
    .m_mem_rdata        (m_mem_rdata),
    .m_mem_rresp        (m_mem_rresp),
    .m_mem_rlast        (m_mem_rlast)
);
