// Top-level testbench of the Hauyne LLC

`timescale 1ns / 1ps
`include "hyl_defs.vh"

`ifndef HYL_TB_INCLUSIVE
`define HYL_TB_INCLUSIVE 1
`endif

module tb_top #(
    parameter int INCLUSIVE = `HYL_TB_INCLUSIVE,
    // Sets per slice of the design under test, smaller for a reduced netlist
    parameter int SET_W = `HYL_SET_W
);

  import hyl_tb_pkg::*;
  import hyl_ref_dpi::*;

  localparam int CORES = `HYL_NUM_CORES;
  localparam int PORTS = `HYL_NUM_MEM_PORTS;
  localparam int WAYS = `HYL_WAYS;
  localparam int INIT_CYCLES = 1 << (SET_W - `HYL_BANK_W);
  localparam int HIT_LATENCY_TARGET = 18;
  localparam real UNIFORM_HIT_TARGET = 80.0;
  localparam real STREAM_TARGET = 85.0;

  // Register map
  localparam bit [11:0] REG_ID = 12'h000;
  localparam bit [11:0] REG_COS_MASK = 12'h010;
  localparam bit [11:0] REG_IO_MASK = 12'h020;
  localparam bit [11:0] REG_REPL_MODE = 12'h024;
  localparam bit [11:0] REG_IRQ_STATUS = 12'h030;
  localparam bit [11:0] REG_IRQ_ENABLE = 12'h034;
  localparam bit [11:0] REG_MAINT_FIRST = 12'h040;
  localparam bit [11:0] REG_MAINT_LAST = 12'h05C;
  localparam bit [11:0] REG_MEM_WR_ERR_COUNT = 12'h060;
  localparam bit [11:0] REG_EVT_COUNT = 12'h080;
  localparam bit [11:0] REG_ECC_COUNT = 12'h100;
  localparam bit [11:0] REG_ECC_LOG = 12'h104;
  localparam bit [31:0] ID_VALUE = 32'h4859_0100;
  localparam bit [31:0] IRQ_ECC_UNCORR = 32'h1;
  localparam bit [31:0] IRQ_MEM_WR_ERR = 32'h2;
  localparam bit [31:0] ECC_LOG_VALID = 32'h8000_0000;
  localparam int EVT_READ_HIT = 0;
  localparam int EVT_READ_MISS = 1;
  localparam int EVT_SNOOP = 2;
  localparam int EVT_WRITE_BACK = 3;
  localparam int EVT_MEM_READ = 4;
  localparam int EVT_MEM_WRITE = 5;
  localparam int EVT_ECC_CORRECTED = 6;
  localparam int EVT_PARK = 7;

  bit clk = 1'b0;
  bit rst = 1'b1;

  always #1.25 clk = ~clk;

  // Core link
  wire [            CORES-1:0] core_req_valid;
  wire [ CORES*`HYL_REQ_W-1:0] core_req_flit;
  wire [            CORES-1:0] core_req_credit;
  wire [            CORES-1:0] core_ursp_valid;
  wire [CORES*`HYL_URSP_W-1:0] core_ursp_flit;
  wire [            CORES-1:0] core_ursp_credit;
  wire [            CORES-1:0] core_srsp_valid;
  wire [CORES*`HYL_SRSP_W-1:0] core_srsp_flit;
  wire [            CORES-1:0] core_srsp_credit;
  wire [            CORES-1:0] core_udat_valid;
  wire [CORES*`HYL_UDAT_W-1:0] core_udat_flit;
  wire [            CORES-1:0] core_udat_credit;
  wire [            CORES-1:0] core_snp_valid;
  wire [ CORES*`HYL_SNP_W-1:0] core_snp_flit;
  wire [            CORES-1:0] core_snp_credit;
  wire [            CORES-1:0] core_drsp_valid;
  wire [CORES*`HYL_DRSP_W-1:0] core_drsp_flit;
  wire [            CORES-1:0] core_drsp_credit;
  wire [            CORES-1:0] core_ddat_valid;
  wire [CORES*`HYL_DDAT_W-1:0] core_ddat_flit;
  wire [            CORES-1:0] core_ddat_credit;

  // Memory ports
  wire [                  PORTS-1:0] mem_awvalid;
  wire [                  PORTS-1:0] mem_awready;
  wire [   PORTS*`HYL_MEM_ID_W-1:0] mem_awid;
  wire [       PORTS*`HYL_PA_W-1:0] mem_awaddr;
  wire [                PORTS*8-1:0] mem_awlen;
  wire [                PORTS*3-1:0] mem_awsize;
  wire [                PORTS*2-1:0] mem_awburst;
  wire [                PORTS*4-1:0] mem_awcache;
  wire [                PORTS*3-1:0] mem_awprot;
  wire [                  PORTS-1:0] mem_wvalid;
  wire [                  PORTS-1:0] mem_wready;
  wire [ PORTS*`HYL_MEM_DATA_W-1:0] mem_wdata;
  wire [               PORTS*64-1:0] mem_wstrb;
  wire [                  PORTS-1:0] mem_wlast;
  wire [                  PORTS-1:0] mem_bvalid;
  wire [                  PORTS-1:0] mem_bready;
  wire [   PORTS*`HYL_MEM_ID_W-1:0] mem_bid;
  wire [                PORTS*2-1:0] mem_bresp;
  wire [                  PORTS-1:0] mem_arvalid;
  wire [                  PORTS-1:0] mem_arready;
  wire [   PORTS*`HYL_MEM_ID_W-1:0] mem_arid;
  wire [       PORTS*`HYL_PA_W-1:0] mem_araddr;
  wire [                PORTS*8-1:0] mem_arlen;
  wire [                PORTS*3-1:0] mem_arsize;
  wire [                PORTS*2-1:0] mem_arburst;
  wire [                PORTS*4-1:0] mem_arcache;
  wire [                PORTS*3-1:0] mem_arprot;
  wire [                  PORTS-1:0] mem_rvalid;
  wire [                  PORTS-1:0] mem_rready;
  wire [   PORTS*`HYL_MEM_ID_W-1:0] mem_rid;
  wire [ PORTS*`HYL_MEM_DATA_W-1:0] mem_rdata;
  wire [                PORTS*2-1:0] mem_rresp;
  wire [                  PORTS-1:0] mem_rlast;

  // I/O port
  wire                          io_awvalid;
  wire                          io_awready;
  wire [     `HYL_IO_ID_W-1:0]  io_awid;
  wire [        `HYL_PA_W-1:0]  io_awaddr;
  wire [                  7:0]  io_awlen;
  wire [                  2:0]  io_awsize;
  wire [                  1:0]  io_awburst;
  wire                          io_awlock;
  wire [                  3:0]  io_awcache;
  wire [                  2:0]  io_awprot;
  wire                          io_wvalid;
  wire                          io_wready;
  wire [   `HYL_IO_DATA_W-1:0]  io_wdata;
  wire [ `HYL_IO_DATA_W/8-1:0]  io_wstrb;
  wire                          io_wlast;
  wire                          io_bvalid;
  wire                          io_bready;
  wire [     `HYL_IO_ID_W-1:0]  io_bid;
  wire [                  1:0]  io_bresp;
  wire                          io_arvalid;
  wire                          io_arready;
  wire [     `HYL_IO_ID_W-1:0]  io_arid;
  wire [        `HYL_PA_W-1:0]  io_araddr;
  wire [                  7:0]  io_arlen;
  wire [                  2:0]  io_arsize;
  wire [                  1:0]  io_arburst;
  wire                          io_arlock;
  wire [                  3:0]  io_arcache;
  wire [                  2:0]  io_arprot;
  wire                          io_rvalid;
  wire                          io_rready;
  wire [     `HYL_IO_ID_W-1:0]  io_rid;
  wire [   `HYL_IO_DATA_W-1:0]  io_rdata;
  wire [                  1:0]  io_rresp;
  wire                          io_rlast;

  // APB
  logic                       apb_psel;
  logic                       apb_penable;
  logic                       apb_pwrite;
  logic [`HYL_APB_ADDR_W-1:0] apb_paddr;
  logic [               31:0] apb_pwdata;
  wire  [               31:0] apb_prdata;
  wire                        apb_pready;
  wire                        apb_pslverr;
  wire                        irq;

  hyl_llc_top #(
      .INCLUSIVE(INCLUSIVE),
      .SET_W    (SET_W)
  ) dut (
      .clk               (clk),
      .rst               (rst),
      .s_core_req_valid  (core_req_valid),
      .s_core_req_flit   (core_req_flit),
      .s_core_req_credit (core_req_credit),
      .s_core_ursp_valid (core_ursp_valid),
      .s_core_ursp_flit  (core_ursp_flit),
      .s_core_ursp_credit(core_ursp_credit),
      .s_core_srsp_valid (core_srsp_valid),
      .s_core_srsp_flit  (core_srsp_flit),
      .s_core_srsp_credit(core_srsp_credit),
      .s_core_udat_valid (core_udat_valid),
      .s_core_udat_flit  (core_udat_flit),
      .s_core_udat_credit(core_udat_credit),
      .m_core_snp_valid  (core_snp_valid),
      .m_core_snp_flit   (core_snp_flit),
      .m_core_snp_credit (core_snp_credit),
      .m_core_drsp_valid (core_drsp_valid),
      .m_core_drsp_flit  (core_drsp_flit),
      .m_core_drsp_credit(core_drsp_credit),
      .m_core_ddat_valid (core_ddat_valid),
      .m_core_ddat_flit  (core_ddat_flit),
      .m_core_ddat_credit(core_ddat_credit),
      .m_mem_awvalid     (mem_awvalid),
      .m_mem_awready     (mem_awready),
      .m_mem_awid        (mem_awid),
      .m_mem_awaddr      (mem_awaddr),
      .m_mem_awlen       (mem_awlen),
      .m_mem_awsize      (mem_awsize),
      .m_mem_awburst     (mem_awburst),
      .m_mem_awcache     (mem_awcache),
      .m_mem_awprot      (mem_awprot),
      .m_mem_wvalid      (mem_wvalid),
      .m_mem_wready      (mem_wready),
      .m_mem_wdata       (mem_wdata),
      .m_mem_wstrb       (mem_wstrb),
      .m_mem_wlast       (mem_wlast),
      .m_mem_bvalid      (mem_bvalid),
      .m_mem_bready      (mem_bready),
      .m_mem_bid         (mem_bid),
      .m_mem_bresp       (mem_bresp),
      .m_mem_arvalid     (mem_arvalid),
      .m_mem_arready     (mem_arready),
      .m_mem_arid        (mem_arid),
      .m_mem_araddr      (mem_araddr),
      .m_mem_arlen       (mem_arlen),
      .m_mem_arsize      (mem_arsize),
      .m_mem_arburst     (mem_arburst),
      .m_mem_arcache     (mem_arcache),
      .m_mem_arprot      (mem_arprot),
      .m_mem_rvalid      (mem_rvalid),
      .m_mem_rready      (mem_rready),
      .m_mem_rid         (mem_rid),
      .m_mem_rdata       (mem_rdata),
      .m_mem_rresp       (mem_rresp),
      .m_mem_rlast       (mem_rlast),
      .s_io_awvalid      (io_awvalid),
      .s_io_awready      (io_awready),
      .s_io_awid         (io_awid),
      .s_io_awaddr       (io_awaddr),
      .s_io_awlen        (io_awlen),
      .s_io_awsize       (io_awsize),
      .s_io_awburst      (io_awburst),
      .s_io_awlock       (io_awlock),
      .s_io_awcache      (io_awcache),
      .s_io_awprot       (io_awprot),
      .s_io_wvalid       (io_wvalid),
      .s_io_wready       (io_wready),
      .s_io_wdata        (io_wdata),
      .s_io_wstrb        (io_wstrb),
      .s_io_wlast        (io_wlast),
      .s_io_bvalid       (io_bvalid),
      .s_io_bready       (io_bready),
      .s_io_bid          (io_bid),
      .s_io_bresp        (io_bresp),
      .s_io_arvalid      (io_arvalid),
      .s_io_arready      (io_arready),
      .s_io_arid         (io_arid),
      .s_io_araddr       (io_araddr),
      .s_io_arlen        (io_arlen),
      .s_io_arsize       (io_arsize),
      .s_io_arburst      (io_arburst),
      .s_io_arlock       (io_arlock),
      .s_io_arcache      (io_arcache),
      .s_io_arprot       (io_arprot),
      .s_io_rvalid       (io_rvalid),
      .s_io_rready       (io_rready),
      .s_io_rid          (io_rid),
      .s_io_rdata        (io_rdata),
      .s_io_rresp        (io_rresp),
      .s_io_rlast        (io_rlast),
      .s_apb_psel        (apb_psel),
      .s_apb_penable     (apb_penable),
      .s_apb_pwrite      (apb_pwrite),
      .s_apb_paddr       (apb_paddr),
      .s_apb_pwdata      (apb_pwdata),
      .s_apb_prdata      (apb_prdata),
      .s_apb_pready      (apb_pready),
      .s_apb_pslverr     (apb_pslverr),
      .irq               (irq)
  );

  event dump_open;

  for (genvar c = 0; c < CORES; c++) begin : g_core
    hyl_l2_model #(
        .CORE_ID(c)
    ) u_l2 (
        .clk          (clk),
        .rst          (rst),
        .m_req_valid  (core_req_valid[c]),
        .m_req_flit   (core_req_flit[c*`HYL_REQ_W+:`HYL_REQ_W]),
        .m_req_credit (core_req_credit[c]),
        .m_ursp_valid (core_ursp_valid[c]),
        .m_ursp_flit  (core_ursp_flit[c*`HYL_URSP_W+:`HYL_URSP_W]),
        .m_ursp_credit(core_ursp_credit[c]),
        .m_srsp_valid (core_srsp_valid[c]),
        .m_srsp_flit  (core_srsp_flit[c*`HYL_SRSP_W+:`HYL_SRSP_W]),
        .m_srsp_credit(core_srsp_credit[c]),
        .m_udat_valid (core_udat_valid[c]),
        .m_udat_flit  (core_udat_flit[c*`HYL_UDAT_W+:`HYL_UDAT_W]),
        .m_udat_credit(core_udat_credit[c]),
        .s_snp_valid  (core_snp_valid[c]),
        .s_snp_flit   (core_snp_flit[c*`HYL_SNP_W+:`HYL_SNP_W]),
        .s_snp_credit (core_snp_credit[c]),
        .s_drsp_valid (core_drsp_valid[c]),
        .s_drsp_flit  (core_drsp_flit[c*`HYL_DRSP_W+:`HYL_DRSP_W]),
        .s_drsp_credit(core_drsp_credit[c]),
        .s_ddat_valid (core_ddat_valid[c]),
        .s_ddat_flit  (core_ddat_flit[c*`HYL_DDAT_W+:`HYL_DDAT_W]),
        .s_ddat_credit(core_ddat_credit[c])
    );

    always @(dump_open) u_l2.report_open();
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_mem
    hyl_axi_mem_slave #(
        .PORT(p)
    ) u_mem (
        .clk      (clk),
        .rst      (rst),
        .s_awvalid(mem_awvalid[p]),
        .s_awready(mem_awready[p]),
        .s_awid   (mem_awid[p*`HYL_MEM_ID_W+:`HYL_MEM_ID_W]),
        .s_awaddr (mem_awaddr[p*`HYL_PA_W+:`HYL_PA_W]),
        .s_awlen  (mem_awlen[p*8+:8]),
        .s_awsize (mem_awsize[p*3+:3]),
        .s_awburst(mem_awburst[p*2+:2]),
        .s_awcache(mem_awcache[p*4+:4]),
        .s_awprot (mem_awprot[p*3+:3]),
        .s_wvalid (mem_wvalid[p]),
        .s_wready (mem_wready[p]),
        .s_wdata  (mem_wdata[p*`HYL_MEM_DATA_W+:`HYL_MEM_DATA_W]),
        .s_wstrb  (mem_wstrb[p*64+:64]),
        .s_wlast  (mem_wlast[p]),
        .s_bvalid (mem_bvalid[p]),
        .s_bready (mem_bready[p]),
        .s_bid    (mem_bid[p*`HYL_MEM_ID_W+:`HYL_MEM_ID_W]),
        .s_bresp  (mem_bresp[p*2+:2]),
        .s_arvalid(mem_arvalid[p]),
        .s_arready(mem_arready[p]),
        .s_arid   (mem_arid[p*`HYL_MEM_ID_W+:`HYL_MEM_ID_W]),
        .s_araddr (mem_araddr[p*`HYL_PA_W+:`HYL_PA_W]),
        .s_arlen  (mem_arlen[p*8+:8]),
        .s_arsize (mem_arsize[p*3+:3]),
        .s_arburst(mem_arburst[p*2+:2]),
        .s_arcache(mem_arcache[p*4+:4]),
        .s_arprot (mem_arprot[p*3+:3]),
        .s_rvalid (mem_rvalid[p]),
        .s_rready (mem_rready[p]),
        .s_rid    (mem_rid[p*`HYL_MEM_ID_W+:`HYL_MEM_ID_W]),
        .s_rdata  (mem_rdata[p*`HYL_MEM_DATA_W+:`HYL_MEM_DATA_W]),
        .s_rresp  (mem_rresp[p*2+:2]),
        .s_rlast  (mem_rlast[p])
    );
  end

  hyl_axi_io_master u_io (
      .clk      (clk),
      .rst      (rst),
      .m_awvalid(io_awvalid),
      .m_awready(io_awready),
      .m_awid   (io_awid),
      .m_awaddr (io_awaddr),
      .m_awlen  (io_awlen),
      .m_awsize (io_awsize),
      .m_awburst(io_awburst),
      .m_awlock (io_awlock),
      .m_awcache(io_awcache),
      .m_awprot (io_awprot),
      .m_wvalid (io_wvalid),
      .m_wready (io_wready),
      .m_wdata  (io_wdata),
      .m_wstrb  (io_wstrb),
      .m_wlast  (io_wlast),
      .m_bvalid (io_bvalid),
      .m_bready (io_bready),
      .m_bid    (io_bid),
      .m_bresp  (io_bresp),
      .m_arvalid(io_arvalid),
      .m_arready(io_arready),
      .m_arid   (io_arid),
      .m_araddr (io_araddr),
      .m_arlen  (io_arlen),
      .m_arsize (io_arsize),
      .m_arburst(io_arburst),
      .m_arlock (io_arlock),
      .m_arcache(io_arcache),
      .m_arprot (io_arprot),
      .m_rvalid (io_rvalid),
      .m_rready (io_rready),
      .m_rid    (io_rid),
      .m_rdata  (io_rdata),
      .m_rresp  (io_rresp),
      .m_rlast  (io_rlast)
  );

  always @(dump_open) u_io.report_open();

  // Cycle counter and monitors

  string  test_name;
  longint max_cycles;
  longint traffic_cycles;
  bit     ref_running;
  bit     init_done;
  longint reset_release;
  longint init_cycle;
  bit     count_beats;
  longint ddat_beats;
  longint mem_reads;
  bit     irq_seen;
  bit [2:0] irq_enable_shadow;
  longint irq_enable_cycle;
  int     region;
  int     watch_slice;
  int     watch_set;
  longint watch_reads;
  longint all_lines[$];
  bit     line_known[longint];

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (rst) begin
      init_done     <= 1'b0;
      reset_release <= cycle + 1;
    end else if (!init_done && (|{core_req_credit, core_ursp_credit, core_srsp_credit,
                                  core_udat_credit})) begin
      init_done  <= 1'b1;
      init_cycle <= cycle;
      if (cycle - reset_release < INIT_CYCLES)
        tb_error($sformatf("upstream credit %0d cycles after reset, inside the %0d-cycle initialization",
                           cycle - reset_release, INIT_CYCLES));
    end
    if (!rst && !init_done) begin
      if (|{mem_arvalid, mem_awvalid, mem_wvalid})
        tb_error("memory port valid during initialization");
      if (|{core_snp_valid, core_drsp_valid, core_ddat_valid})
        tb_error("downstream flit to a core during initialization");
      if (io_awready || io_wready || io_arready) tb_error("I/O port ready during initialization");
    end
    if (count_beats) ddat_beats += $countones(core_ddat_valid);
    if (!rst) mem_reads += $countones(mem_rvalid & mem_rready);
    if (!rst && irq) irq_seen = 1'b1;
    if (rst) irq_enable_shadow = '0;
    if (!rst && irq && irq_enable_shadow == 0 && cycle > irq_enable_cycle + 2)
      tb_error("irq high while IRQ_ENABLE is zero");
    for (int p = 0; p < PORTS; p++) begin
      longint line;
      line = longint'(mem_araddr[p*`HYL_PA_W+6+:`HYL_LINE_W]);
      if (!rst && mem_arvalid[p] && mem_arready[p] && slice_of(line) == watch_slice &&
          int'(line[`HYL_SET_W-1:0]) == watch_set)
        watch_reads++;
    end
    if (cycle > max_cycles) $fatal(1, "cycle limit of %0d reached", max_cycles);
  end

  // Commit log from the hook wires of every slice, with each entry's allocation cycle
  typedef struct {
    longint cycle;
    int     slice;
    int     entry;
    longint line;
    int     txn;
    int     agent;
    longint alloc_cycle;
  } commit_t;

  commit_t commit_log[$];
  longint  alloc_at  [`HYL_NUM_SLICES][64];

  for (genvar s = 0; s < `HYL_NUM_SLICES; s++) begin : g_hook
    always @(posedge clk) begin
      if (!rst) begin
        if (dut.g_slice[s].u_slice.commit_valid) begin
          commit_t event_record;
          event_record.cycle       = cycle;
          event_record.slice       = s;
          event_record.entry       = int'(dut.g_slice[s].u_slice.commit_entry);
          event_record.line        = longint'(dut.g_slice[s].u_slice.commit_line);
          event_record.txn         = int'(dut.g_slice[s].u_slice.commit_txn);
          event_record.agent       = int'(dut.g_slice[s].u_slice.commit_agent);
          event_record.alloc_cycle = alloc_at[s][event_record.entry];
          commit_log.push_back(event_record);
        end
        if (dut.g_slice[s].u_slice.alloc_valid)
          alloc_at[s][int'(dut.g_slice[s].u_slice.alloc_entry)] = cycle;
      end
    end
  end

  // APB driver

  task automatic apb_access(input bit write, input bit [`HYL_APB_ADDR_W-1:0] addr,
                            input bit [31:0] wdata, output bit [31:0] rdata, output bit slverr);
    int waited;
    @(posedge clk);
    apb_psel    <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite  <= write;
    apb_paddr   <= addr;
    apb_pwdata  <= wdata;
    @(posedge clk);
    apb_penable <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > 64) begin
        tb_error($sformatf("APB access to %0h got no PREADY", addr));
        break;
      end
    end while (!apb_pready);
    if (waited != 1)
      tb_error($sformatf("APB access to %0h took %0d access cycles", addr, waited));
    rdata  = apb_prdata;
    slverr = apb_pslverr;
    if (write && !slverr && addr == REG_IRQ_ENABLE) begin
      irq_enable_shadow = wdata[2:0];
      irq_enable_cycle  = cycle;
    end
    apb_psel    <= 1'b0;
    apb_penable <= 1'b0;
  endtask

  task automatic apb_write(input bit [`HYL_APB_ADDR_W-1:0] addr, input bit [31:0] data,
                           input bit expect_error = 1'b0);
    bit [31:0] unused;
    bit slverr;
    apb_access(1'b1, addr, data, unused, slverr);
    if (slverr != expect_error)
      tb_error($sformatf("APB write of %0h to %0h: PSLVERR %0d, expected %0d", data, addr, slverr,
                         expect_error));
  endtask

  task automatic apb_read(input bit [`HYL_APB_ADDR_W-1:0] addr, output bit [31:0] data,
                          input bit expect_error = 1'b0);
    bit slverr;
    apb_access(1'b0, addr, '0, data, slverr);
    if (slverr != expect_error)
      tb_error($sformatf("APB read of %0h: PSLVERR %0d, expected %0d", addr, slverr,
                         expect_error));
  endtask

  // Read a register and compare the bits under the mask
  task automatic apb_expect(input bit [`HYL_APB_ADDR_W-1:0] addr, input bit [31:0] expected,
                            input string what, input bit [31:0] mask = '1);
    bit [31:0] value;
    apb_read(addr, value);
    if ((value & mask) != (expected & mask))
      tb_error($sformatf("%s: register %0h reads %0h, expected %0h under mask %0h", what, addr,
                         value, expected, mask));
  endtask

  task automatic read_event(int index, output longint value);
    bit [31:0] data;
    apb_read(REG_EVT_COUNT + 12'(4 * index), data);
    value = longint'(data);
  endtask

  function automatic longint memory_reads();
    return g_mem[0].u_mem.read_count + g_mem[1].u_mem.read_count;
  endfunction

  function automatic longint memory_writes();
    return g_mem[0].u_mem.write_count + g_mem[1].u_mem.write_count;
  endfunction

  // Settings

  function automatic void set_memory(int fixed_latency, int latency_min, int latency_max,
                                     int ready_pct, int read_error_pct, int write_error_pct);
    g_mem[0].u_mem.fixed_latency   = fixed_latency;
    g_mem[0].u_mem.latency_min     = latency_min;
    g_mem[0].u_mem.latency_max     = latency_max;
    g_mem[0].u_mem.ready_pct       = ready_pct;
    g_mem[0].u_mem.read_error_pct  = read_error_pct;
    g_mem[0].u_mem.write_error_pct = write_error_pct;
    g_mem[1].u_mem.fixed_latency   = fixed_latency;
    g_mem[1].u_mem.latency_min     = latency_min;
    g_mem[1].u_mem.latency_max     = latency_max;
    g_mem[1].u_mem.ready_pct       = ready_pct;
    g_mem[1].u_mem.read_error_pct  = read_error_pct;
    g_mem[1].u_mem.write_error_pct = write_error_pct;
  endfunction

  // Memory settings from the plusargs, before any test changes them
  function automatic void memory_plusargs();
    int fixed_latency;
    int latency_min;
    int latency_max;
    int ready_pct;
    int read_error_pct;
    int write_error_pct;
    fixed_latency   = 0;
    latency_min     = 10;
    latency_max     = 80;
    ready_pct       = 70;
    read_error_pct  = 0;
    write_error_pct = 0;
    void'($value$plusargs("mem_fixed_latency=%d", fixed_latency));
    void'($value$plusargs("mem_latency_min=%d", latency_min));
    void'($value$plusargs("mem_latency_max=%d", latency_max));
    void'($value$plusargs("mem_ready_pct=%d", ready_pct));
    void'($value$plusargs("mem_read_error_pct=%d", read_error_pct));
    void'($value$plusargs("mem_write_error_pct=%d", write_error_pct));
    set_memory(fixed_latency, latency_min, latency_max, ready_pct, read_error_pct,
               write_error_pct);
  endfunction

  function automatic void set_errors(int read_error_pct, int write_error_pct);
    g_mem[0].u_mem.read_error_pct  = read_error_pct;
    g_mem[1].u_mem.read_error_pct  = read_error_pct;
    g_mem[0].u_mem.write_error_pct = write_error_pct;
    g_mem[1].u_mem.write_error_pct = write_error_pct;
  endfunction

  // Random traffic with backpressure on every core channel
  function automatic void l2_backpressure(int core);
    l2_cfg[core].delay_max  = 6;
    l2_cfg[core].credit_pct = 60;
    l2_cfg[core].cos        = -1;
  endfunction

  function automatic void random_traffic(bit on);
    for (int c = 0; c < CORES; c++) l2_cfg[c].random_on = on;
  endfunction

  // Retirement bound of the specification, from the slowest memory and core answers
  function automatic int watchdog_bound();
    longint memory_time;
    longint core_time;
    memory_time = (g_mem[0].u_mem.fixed_latency > 0) ? g_mem[0].u_mem.fixed_latency :
        g_mem[0].u_mem.latency_max;
    memory_time += 64;
    core_time = 32;
    for (int c = 0; c < CORES; c++) begin
      if (2 * l2_cfg[c].delay_max + 32 > core_time) core_time = 2 * l2_cfg[c].delay_max + 32;
    end
    return int'(40 * (2 * memory_time + 2 * core_time + 64));
  endfunction

  // Address sets

  function automatic void remember(longint line);
    if (!line_known.exists(line)) begin
      line_known[line] = 1'b1;
      all_lines.push_back(line);
    end
  endfunction

  // Lines of one core, spread over every slice and random sets
  function automatic void private_lines(int core, int count, ref longint lines[$]);
    region++;
    lines.delete();
    for (int i = 0; i < count; i++) begin
      lines.push_back(make_line(i % 8, $urandom_range((1 << `HYL_SET_W) - 1),
                                (longint'(core + 1) << 24) | (longint'(region) << 14) | i));
      remember(lines[i]);
    end
  endfunction

  // Lines of one set of one slice
  function automatic void set_lines(int slice, int set, int count, ref longint lines[$]);
    region++;
    lines.delete();
    for (int i = 0; i < count; i++) begin
      lines.push_back(make_line(slice, set, (longint'(region) << 14) | i));
      remember(lines[i]);
    end
  endfunction

  function automatic void push(int core, l2_op_t op);
    l2_ops[core].push_back(op);
  endfunction

  // Waiting

  function automatic bit all_idle();
    for (int c = 0; c < CORES; c++) begin
      if (!l2_idle[c] || l2_ops[c].size() > 0) return 1'b0;
    end
    return g_mem[0].u_mem.idle() && g_mem[1].u_mem.idle() && u_io.idle();
  endfunction

  task automatic wait_idle(longint limit = 100000);
    longint start;
    int quiet;
    start = cycle;
    quiet = 0;
    while (quiet < 4) begin
      @(posedge clk);
      quiet = all_idle() ? quiet + 1 : 0;
      if (cycle - start > limit) begin
        $display("open transactions at cycle %0d:", cycle);
        ->dump_open;
        @(posedge clk);
        $fatal(1, "traffic did not drain within %0d cycles", limit);
      end
    end
  endtask

  task automatic wait_cycles(longint count);
    repeat (count) @(posedge clk);
  endtask

  task automatic reset_block(int cycles_high = 8);
    @(posedge clk);
    rst <= 1'b1;
    repeat (cycles_high) @(posedge clk);
    rst <= 1'b0;
  endtask

  task automatic wait_init();
    int waited;
    waited = 0;
    while (!init_done) begin
      @(posedge clk);
      waited++;
      if (waited > 4 * INIT_CYCLES + 1000) $fatal(1, "no upstream credit after reset");
    end
    repeat (8) @(posedge clk);
  endtask

  task automatic start_test();
    hyl_ref_init(INCLUSIVE, tb_seed, watchdog_bound());
    hyl_ref_io_watch();
    u_io.max_age = watchdog_bound();
    ref_running = 1'b1;
    reset_block();
    wait_init();
  endtask

  // Every core writes back its dirty lines, then core 0 reads every line once
  task automatic final_sweep();
    for (int c = 0; c < CORES; c++) begin
      l2_cfg[c].random_on = 1'b0;
      push(c, make_op(OP_WAIT_IDLE));
      push(c, make_op(OP_FLUSH));
    end
    u_io.random_on = 1'b0;
    wait_idle();
    foreach (u_io.touched[line]) remember(line);
    foreach (all_lines[k]) push(0, make_op(OP_LOAD, all_lines[k], AFTER_DROP));
    wait_idle();
  endtask

  task automatic finish_test();
    int model_errors;
    repeat (200) @(posedge clk);
    model_errors = hyl_ref_final();
    if (model_errors == 0 && tb_errors == 0 && ref_errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d testbench errors, %0d reference-model errors", tb_errors,
             (model_errors > ref_errors) ? model_errors : ref_errors);
    end
    $finish;
  endtask

  function automatic void print_stats();
    for (int c = 0; c < CORES; c++) begin
      $display("core %0d: requests %0d grants %0d err %0d loads %0d stores %0d evictions %0d silent %0d snoops %0d wb-hits %0d",
               c, l2_stat[c].requests, l2_stat[c].grants, l2_stat[c].err_grants,
               l2_stat[c].loads, l2_stat[c].stores, l2_stat[c].evictions,
               l2_stat[c].silent_drops, l2_stat[c].snoops, l2_stat[c].wb_buffer_hits);
      $display("core %0d: mean request %0d cycles, mean eviction %0d cycles, stalls on credit %0d on buffers %0d, random operations skipped %0d",
               c, l2_stat[c].request_cycles / (l2_stat[c].grants > 0 ? l2_stat[c].grants : 1),
               l2_stat[c].eviction_cycles / (l2_stat[c].evictions > 0 ? l2_stat[c].evictions : 1),
               l2_stat[c].stall_credit, l2_stat[c].stall_buffer, l2_stat[c].random_skipped);
    end
    for (int p = 0; p < PORTS; p++) begin
      $display("memory %0d: reads %0d writes %0d read errors %0d write errors %0d", p,
               p == 0 ? g_mem[0].u_mem.read_count : g_mem[1].u_mem.read_count,
               p == 0 ? g_mem[0].u_mem.write_count : g_mem[1].u_mem.write_count,
               p == 0 ? g_mem[0].u_mem.read_errors : g_mem[1].u_mem.read_errors,
               p == 0 ? g_mem[0].u_mem.write_errors : g_mem[1].u_mem.write_errors);
    end
  endfunction

  function automatic longint sum_stat(string name);
    longint total;
    total = 0;
    for (int c = 0; c < CORES; c++) begin
      case (name)
        "err_grants":     total += l2_stat[c].err_grants;
        "snoops":         total += l2_stat[c].snoops;
        "snoops_on_m":    total += l2_stat[c].snoops_on_m;
        "snoops_once":    total += l2_stat[c].snoops_once;
        "once_on_m":      total += l2_stat[c].once_on_m;
        "snoops_on_pinned": total += l2_stat[c].snoops_on_pinned;
        "upgrade_data":   total += l2_stat[c].upgrade_data;
        "wb_buffer_hits": total += l2_stat[c].wb_buffer_hits;
        "requests":       total += l2_stat[c].requests;
        "writebacks":     total += l2_stat[c].writebacks;
        "evictions":      total += l2_stat[c].evictions;
        default:          tb_error($sformatf("no statistic %s", name));
      endcase
    end
    return total;
  endfunction

  // ECC hook: flip one stored bit in every way's row of a line

  task automatic flip_all_ways(longint line, int beat, int bit_index);
    int slice;
    int set;
    bit [12:0] row;
    slice = slice_of(line);
    set   = int'(line[`HYL_SET_W-1:0]);
    for (int way = 0; way < WAYS; way++) begin
      row = {set[`HYL_SET_W-1:2], way[3:0], beat[0]};
      case (slice)
        0: dut.g_slice[0].u_slice.u_data_array.tb_flip(set[1:0], row, bit_index[8:0]);
        1: dut.g_slice[1].u_slice.u_data_array.tb_flip(set[1:0], row, bit_index[8:0]);
        2: dut.g_slice[2].u_slice.u_data_array.tb_flip(set[1:0], row, bit_index[8:0]);
        3: dut.g_slice[3].u_slice.u_data_array.tb_flip(set[1:0], row, bit_index[8:0]);
        4: dut.g_slice[4].u_slice.u_data_array.tb_flip(set[1:0], row, bit_index[8:0]);
        5: dut.g_slice[5].u_slice.u_data_array.tb_flip(set[1:0], row, bit_index[8:0]);
        6: dut.g_slice[6].u_slice.u_data_array.tb_flip(set[1:0], row, bit_index[8:0]);
        default: dut.g_slice[7].u_slice.u_data_array.tb_flip(set[1:0], row, bit_index[8:0]);
      endcase
    end
  endtask

  // Tests

  task automatic t_smoke();
    longint lines[$];
    start_test();
    private_lines(0, 8, lines);
    foreach (lines[k]) push(0, make_op(OP_LOAD, lines[k]));
    push(0, make_op(OP_WAIT_IDLE));
    foreach (lines[k]) begin
      push(0, make_op(OP_STORE, lines[k]));
      push(0, make_op(OP_LOAD, lines[k]));
    end
    push(0, make_op(OP_WAIT_IDLE));
    foreach (lines[k]) push(0, make_op(OP_EVICT, lines[k], AFTER_KEEP, 1'b1));
    push(0, make_op(OP_WAIT_IDLE));
    foreach (lines[k]) push(0, make_op(OP_LOAD, lines[k]));
    foreach (lines[k]) push(0, make_op(OP_STORE, lines[k]));
    wait_idle();
    final_sweep();
    print_stats();
  endtask

  task automatic t_hit_latency();
    longint lines[$];
    longint worst;
    start_test();
    private_lines(0, 16, lines);
    foreach (lines[k]) push(0, make_op(OP_LOAD, lines[k], AFTER_EVICT));
    wait_idle();
    worst = 0;
    foreach (lines[k]) begin
      push(0, make_op(OP_LOAD, lines[k], AFTER_EVICT));
      wait_idle();
      if (l2_stat[0].last_latency > worst) worst = l2_stat[0].last_latency;
    end
    $display("MEASURE hit_latency_cycles=%0d", worst);
    if (worst > HIT_LATENCY_TARGET)
      tb_error($sformatf("read hit latency %0d cycles, target %0d", worst, HIT_LATENCY_TARGET));
  endtask

  // Back-to-back read hits from every core; returns the share of the ports' beat slots used
  task automatic hit_bandwidth(after_e after, output real percent, input bit with_walk = 1'b0);
    longint lines[$];
    longint window;
    int depth;
    depth = 48;
    void'($value$plusargs("l2_ddat_depth=%d", depth));
    window = 4000;
    void'($value$plusargs("window=%d", window));
    for (int c = 0; c < CORES; c++) begin
      l2_cfg[c].ddat_depth      = depth;
      l2_cfg[c].drsp_depth      = 8;
      l2_cfg[c].max_outstanding = depth / 2;
    end
    start_test();
    for (int c = 0; c < CORES; c++) begin
      private_lines(c, 64, lines);
      l2_hot[c] = lines;
      foreach (lines[k]) push(c, make_op(OP_LOAD, lines[k], AFTER_EVICT));
    end
    wait_idle();
    for (int c = 0; c < CORES; c++) begin
      l2_cfg[c].load_weight  = 100;
      l2_cfg[c].store_weight = 0;
      l2_cfg[c].evict_weight = 0;
      l2_cfg[c].load_after   = after;
      l2_cfg[c].issue_pct    = 100;
    end
    random_traffic(1'b1);
    wait_cycles(500);
    if (with_walk) hit_walk_begin();
    ddat_beats  = 0;
    count_beats = 1'b1;
    wait_cycles(window);
    count_beats = 1'b0;
    if (with_walk) hit_walk_check();
    random_traffic(1'b0);
    wait_idle();
    print_stats();
    percent = 100.0 * real'(ddat_beats) / real'(CORES * window);
  endtask

  task automatic t_uniform_hits();
    real percent;
    hit_bandwidth(AFTER_DROP, percent);
    $display("MEASURE uniform_hit_bw_pct=%0.1f", percent);
    if (percent < UNIFORM_HIT_TARGET)
      tb_error($sformatf("uniform hit bandwidth %0.1f%%, target %0.1f%%", percent,
                         UNIFORM_HIT_TARGET));
  endtask

  // Streaming misses over a few sets per slice, so that the LLC fills quickly
  task automatic stream(bit dirty, output real percent);
    int     sets;
    int     per_core;
    int     depth;
    longint capacity;
    longint first_read;
    longint last_read;
    longint start_cycle;
    longint end_cycle;
    longint line;
    sets     = 16;
    per_core = 1024;
    depth    = 62;
    void'($value$plusargs("stream_sets=%d", sets));
    void'($value$plusargs("stream_lines=%d", per_core));
    void'($value$plusargs("l2_ddat_depth=%d", depth));
    set_memory(100, 100, 100, 100, 0, 0);
    for (int c = 0; c < CORES; c++) begin
      l2_cfg[c].ddat_depth      = depth;
      l2_cfg[c].max_outstanding = depth / 2;
    end
    start_test();

    region++;
    for (int j = 0; j < per_core; j++) begin
      for (int c = 0; c < CORES; c++) begin
        line = make_line((j + c) % 8, j % sets, (longint'(region) << 20) | (j / sets));
        if (dirty) push(c, make_op(OP_STORE, line, AFTER_EVICT));
        else push(c, make_op(OP_LOAD, line, AFTER_EVICT));
      end
    end

    // Measure once the LLC sets in use are full, so every miss has a victim
    capacity   = longint'(sets) * WAYS * `HYL_NUM_SLICES;
    first_read = capacity + 256;
    last_read  = longint'(per_core) * CORES - 256;
    if (last_read <= first_read + 256) $fatal(1, "stream too short for the LLC capacity in use");
    mem_reads = 0;
    while (mem_reads < first_read) @(posedge clk);
    start_cycle = cycle;
    first_read  = mem_reads;
    while (mem_reads < last_read) @(posedge clk);
    end_cycle = cycle;
    last_read = mem_reads;
    wait_idle();
    percent = 100.0 * real'(last_read - first_read) / real'(PORTS * (end_cycle - start_cycle));
    print_stats();
    if (dirty && g_mem[0].u_mem.write_count + g_mem[1].u_mem.write_count < capacity)
      tb_error("dirty stream wrote fewer lines to memory than the LLC holds");
  endtask

  task automatic t_stream_clean();
    real percent;
    stream(1'b0, percent);
    $display("MEASURE stream_clean_pct=%0.1f", percent);
    if (percent < STREAM_TARGET)
      tb_error($sformatf("clean stream %0.1f%% of memory read bandwidth, target %0.1f%%",
                         percent, STREAM_TARGET));
  endtask

  task automatic t_stream_dirty();
    real percent;
    stream(1'b1, percent);
    $display("MEASURE stream_dirty_pct=%0.1f", percent);
    if (percent < STREAM_TARGET)
      tb_error($sformatf("dirty stream %0.1f%% of memory read bandwidth, target %0.1f%%",
                         percent, STREAM_TARGET));
  endtask

  task automatic t_random_private();
    longint lines[$];
    for (int c = 0; c < CORES; c++) l2_backpressure(c);
    start_test();
    for (int c = 0; c < CORES; c++) begin
      private_lines(c, 24, lines);
      l2_hot[c] = lines;
    end
    random_traffic(1'b1);
    wait_cycles(traffic_cycles);
    random_traffic(1'b0);
    wait_idle();
    print_stats();
    final_sweep();
  endtask

  task automatic t_random_shared();
    longint lines[$];
    longint spread[$];
    for (int c = 0; c < CORES; c++) begin
      l2_backpressure(c);
      l2_cfg[c].issue_pct = 40;
    end
    start_test();
    set_lines($urandom_range(7), $urandom_range((1 << `HYL_SET_W) - 1), 8, lines);
    private_lines(0, 8, spread);
    foreach (spread[k]) lines.push_back(spread[k]);
    for (int c = 0; c < CORES; c++) l2_hot[c] = lines;
    random_traffic(1'b1);
    wait_cycles(traffic_cycles);
    random_traffic(1'b0);
    wait_idle();
    print_stats();
    if (sum_stat("snoops") == 0) tb_error("shared traffic produced no snoop");
    final_sweep();
  endtask

  // The owner's WriteBack leaves at a sweep of offsets from the reader's request
  task automatic t_wb_cross_snoop();
    longint lines[$];
    start_test();
    private_lines(0, 24, lines);
    foreach (lines[k]) begin
      push(0, make_op(OP_STORE, lines[k]));
      wait_idle();
      push(1, make_op(OP_LOAD, lines[k]));
      push(0, make_op(OP_DELAY, 0, AFTER_KEEP, 1'b0, k));
      push(0, make_op(OP_EVICT, lines[k], AFTER_KEEP, 1'b1));
      wait_idle();
      push(1, make_op(OP_EVICT, lines[k]));
      wait_idle();
      push(2, make_op(OP_LOAD, lines[k], AFTER_DROP));
      wait_idle();
    end
    print_stats();
    if (l2_stat[0].wb_buffer_hits == 0)
      tb_error("no snoop met the owner's WriteBack in its writeback buffer");
    final_sweep();
  endtask

  task automatic t_silent_forwarder();
    longint lines[$];
    start_test();
    private_lines(0, 24, lines);
    for (int k = 0; k < 24; k++) begin
      case (k % 3)
        // Clean line: the F copy is dropped, a third core reads
        0: begin
          push(0, make_op(OP_LOAD, lines[k]));
          wait_idle();
          push(1, make_op(OP_LOAD, lines[k]));
          wait_idle();
          push(1, make_op(OP_EVICT, lines[k]));
          wait_idle();
          push(2, make_op(OP_LOAD, lines[k]));
        end
        // Dirty line forwarded to F, then F dropped
        1: begin
          push(0, make_op(OP_STORE, lines[k]));
          wait_idle();
          push(1, make_op(OP_LOAD, lines[k]));
          wait_idle();
          push(1, make_op(OP_EVICT, lines[k]));
          wait_idle();
          push(2, make_op(OP_LOAD, lines[k]));
        end
        // ReadUnique finds the forwarder gone
        default: begin
          push(0, make_op(OP_LOAD, lines[k]));
          wait_idle();
          push(1, make_op(OP_LOAD, lines[k]));
          wait_idle();
          push(1, make_op(OP_EVICT, lines[k]));
          wait_idle();
          push(3, make_op(OP_STORE, lines[k]));
        end
      endcase
      wait_idle();
    end
    print_stats();
    if (l2_stat[1].snoops_on_invalid == 0)
      tb_error("no snoop reached the forwarder after its silent eviction");
    final_sweep();
  endtask

  // More lines held M in one set than it has ways
  task automatic t_victim_backinv();
    longint lines[$];
    start_test();
    set_lines($urandom_range(7), $urandom_range((1 << `HYL_SET_W) - 1), 32, lines);
    foreach (lines[k]) push(k % CORES, make_op(OP_STORE, lines[k]));
    wait_idle();
    foreach (lines[k]) push((k + 1) % CORES, make_op(OP_LOAD, lines[k], AFTER_DROP));
    wait_idle();
    print_stats();
    if (sum_stat("snoops_on_m") == 0) tb_error("no back-invalidation reached a line held M");
    final_sweep();
  endtask

  // Loads of lines the core does not hold, each alone, checking whether it
  // reached memory. Lines are dropped silently, so no snoop follows them.
  task automatic expect_resident(int core, longint lines[$], bit resident, string what);
    longint reads_before;
    foreach (lines[k]) begin
      reads_before = memory_reads();
      push(core, make_op(OP_LOAD, lines[k], AFTER_DROP));
      wait_idle();
      if (resident && memory_reads() != reads_before)
        tb_error($sformatf("%s: line %0h missed in the LLC", what, lines[k]));
      if (!resident && memory_reads() == reads_before)
        tb_error($sformatf("%s: line %0h still hit in the LLC", what, lines[k]));
    end
  endtask

  // Requests of one set from several cores a few cycles apart. Their
  // commits must follow their arrival at the slice.
  task automatic age_order(longint lines[$], int gap, string what);
    int     first;
    longint last_alloc;
    int     seen;
    first = commit_log.size();
    foreach (lines[k]) begin
      push(k % CORES, make_op(OP_DELAY, 0, AFTER_KEEP, 1'b0, k * gap));
      push(k % CORES, make_op(OP_LOAD, lines[k], AFTER_DROP));
    end
    wait_idle();
    last_alloc = -1;
    seen = 0;
    for (int i = first; i < commit_log.size(); i++) begin
      bit mine;
      mine = 1'b0;
      foreach (lines[k]) if (commit_log[i].line == lines[k]) mine = 1'b1;
      if (!mine || commit_log[i].txn != `HYL_TXN_READ_SHARED) continue;
      seen++;
      if (commit_log[i].alloc_cycle < last_alloc)
        tb_error($sformatf("%s: line %0h arrived at cycle %0d but committed after a request of cycle %0d",
                           what, commit_log[i].line, commit_log[i].alloc_cycle, last_alloc));
      if (commit_log[i].alloc_cycle > last_alloc) last_alloc = commit_log[i].alloc_cycle;
    end
    if (seen != lines.size())
      tb_error($sformatf("%s: %0d commits seen for %0d requests", what, seen, lines.size()));
  endtask

  // Class 0 may fill way 0 only and class 1 the other fifteen
  task automatic t_one_way_mask();
    longint keep[$];
    longint walk[$];
    longint waiters[$];
    longint hot[$];
    longint parks_before;
    longint parks_after;
    int slice;
    int set;
    set_memory(0, 10, 400, 70, 0, 0);
    start_test();
    slice = $urandom_range(7);
    set   = $urandom_range((1 << `HYL_SET_W) - 1);
    apb_write(REG_COS_MASK, 32'h0001);
    apb_write(REG_COS_MASK + 4, 32'hFFFE);
    apb_expect(REG_COS_MASK, 32'h0001, "COS_MASK[0]");
    apb_expect(REG_COS_MASK + 4, 32'hFFFE, "COS_MASK[1]");
    for (int c = 0; c < CORES; c++) l2_cfg[c].cos = 0;
    l2_cfg[7].cos = 1;

    // Class 1 fills four of its ways, class 0 walks through six lines
    set_lines(slice, set, 4, keep);
    expect_resident(7, keep, 1'b0, "first class-1 fill");
    set_lines(slice, set, 6, walk);
    expect_resident(0, walk, 1'b0, "first class-0 fill");

    // Only the last class-0 line stays, and the class-1 lines stay too
    expect_resident(1, walk[5:5], 1'b1, "last class-0 line");
    expect_resident(1, walk[0:1], 1'b0, "earlier class-0 lines");
    expect_resident(7, keep, 1'b1, "class-1 lines after class-0 traffic");

    // Misses that all wait for the one way, served in arrival order
    read_event(EVT_PARK, parks_before);
    set_memory(400, 400, 400, 100, 0, 0);
    set_lines(slice, set, 8, waiters);
    age_order(waiters, 4, "one-way set");
    read_event(EVT_PARK, parks_after);
    if (parks_after == parks_before) tb_error("no request parked on the one-way set");
    expect_resident(7, keep, 1'b1, "class-1 lines after the waiters");

    // Random traffic of every core on the hot set, all in class 0
    set_memory(0, 10, 400, 70, 0, 0);
    l2_cfg[7].cos = 0;
    set_lines(slice, set, 8, hot);
    foreach (walk[k]) hot.push_back(walk[k]);
    for (int c = 0; c < CORES; c++) begin
      l2_backpressure(c);
      l2_cfg[c].cos       = 0;
      l2_cfg[c].issue_pct = 30;
      l2_hot[c]           = hot;
    end
    random_traffic(1'b1);
    wait_cycles(traffic_cycles / 2);
    random_traffic(1'b0);
    wait_idle();
    print_stats();
    final_sweep();
  endtask

  // Every allowed way of a set held by a miss in flight while the class
  // mask moves, with class 1 kept to the upper eight ways throughout
  task automatic t_mask_change_locked();
    longint keep[$];
    longint waiters[$];
    longint hot[$];
    longint parks_before;
    longint parks_after;
    bit [15:0] mask;
    bit     writer_on;
    int     mask_writes;
    int     slice;
    int     set;
    set_memory(0, 10, 600, 70, 0, 0);
    start_test();
    slice = $urandom_range(7);
    set   = $urandom_range((1 << `HYL_SET_W) - 1);
    watch_slice = slice;
    watch_set   = set;
    apb_write(REG_COS_MASK + 4, 32'hFF00);
    apb_write(REG_COS_MASK, 32'h0003);
    for (int c = 0; c < CORES; c++) l2_cfg[c].cos = 0;
    l2_cfg[7].cos = 1;
    set_lines(slice, set, 4, keep);
    expect_resident(7, keep, 1'b0, "class-1 fill");

    // Fourteen misses of class 0 against two allowed ways and slow memory
    read_event(EVT_PARK, parks_before);
    set_memory(500, 500, 500, 100, 0, 0);
    set_lines(slice, set, 14, waiters);
    watch_reads = 0;
    foreach (waiters[k]) push(k % 7, make_op(OP_LOAD, waiters[k]));
    wait_cycles(150);
    if (watch_reads != 2)
      tb_error($sformatf("%0d memory reads of the set with two ways allowed and locked",
                         watch_reads));

    // New ways wake the parked requests, and a rewrite of the same mask adds none
    apb_write(REG_COS_MASK, 32'h000C);
    wait_cycles(100);
    if (watch_reads != 4)
      tb_error($sformatf("%0d memory reads of the set after two more ways were allowed",
                         watch_reads));
    apb_write(REG_COS_MASK, 32'h000C);
    wait_cycles(100);
    if (watch_reads != 4)
      tb_error($sformatf("%0d memory reads of the set after the same mask was written again",
                         watch_reads));
    apb_write(REG_COS_MASK, 32'h0030);
    wait_cycles(100);
    if (watch_reads != 6)
      tb_error($sformatf("%0d memory reads of the set after ways 4 and 5 were allowed",
                         watch_reads));
    apb_write(REG_COS_MASK, 32'h00C0);
    wait_idle();
    if (watch_reads != waiters.size())
      tb_error($sformatf("%0d memory reads for %0d misses of the set", watch_reads,
                         waiters.size()));
    read_event(EVT_PARK, parks_after);
    if (parks_after == parks_before) tb_error("no request parked with every allowed way locked");
    expect_resident(7, keep, 1'b1, "class-1 lines after the mask changes");

    // Random traffic while the mask keeps moving, rewrites of one value included
    set_memory(0, 10, 600, 70, 0, 0);
    set_lines(slice, set, 12, hot);
    foreach (waiters[k]) if (k < 4) hot.push_back(waiters[k]);
    for (int c = 0; c < 7; c++) begin
      l2_backpressure(c);
      l2_cfg[c].cos       = 0;
      l2_cfg[c].issue_pct = 40;
      l2_hot[c]           = hot;
    end
    random_traffic(1'b1);
    l2_cfg[7].random_on = 1'b0;
    writer_on   = 1'b1;
    mask_writes = 0;
    mask        = 16'h0003;
    fork
      while (writer_on) begin
        wait_cycles($urandom_range(150, 1));
        if (!writer_on) break;
        if ($urandom_range(3) != 0) begin
          mask = 16'($urandom()) & 16'h00FF;
          if (mask == 0) mask = 16'h0080 >> $urandom_range(7);
        end
        apb_write(REG_COS_MASK, {16'h0, mask});
        mask_writes++;
      end
    join_none
    wait_cycles(traffic_cycles / 2);
    writer_on = 1'b0;
    random_traffic(1'b0);
    wait_idle();
    wait_cycles(200);
    $display("class mask written %0d times under traffic", mask_writes);
    print_stats();

    // Fills of class 0 stayed in the lower half. WriteBacks in the
    // non-inclusive build allocate without a class, so the check is left to
    // the inclusive build there.
    if (INCLUSIVE) expect_resident(7, keep, 1'b1, "class-1 lines after random mask changes");
    final_sweep();
  endtask

  task automatic t_mem_read_err();
    longint lines[$];
    int rate;
    rate = 10;
    void'($value$plusargs("error_pct=%d", rate));
    for (int c = 0; c < CORES; c++) l2_backpressure(c);
    start_test();
    set_errors(rate, 0);
    for (int c = 0; c < CORES; c++) begin
      private_lines(c, 24, lines);
      l2_hot[c] = lines;
    end
    random_traffic(1'b1);
    wait_cycles(traffic_cycles / 2);
    random_traffic(1'b0);
    wait_idle();

    // Misses whose victims are held M, with the read failing
    set_errors(30, 0);
    set_lines($urandom_range(7), $urandom_range((1 << `HYL_SET_W) - 1), 32, lines);
    foreach (lines[k]) push(k % CORES, make_op(OP_STORE, lines[k]));
    wait_idle();
    set_errors(0, 0);
    print_stats();
    if (sum_stat("err_grants") == 0) tb_error("no read error reached a core");
    final_sweep();
  endtask

  // Memory write errors: count, status, enable and write-one-to-clear
  task automatic write_error_round(int round);
    longint lines[$];
    set_lines(round % 8, 7 + round, 40, lines);
    foreach (lines[k]) push(k % CORES, make_op(OP_STORE, lines[k], AFTER_EVICT));
    wait_idle();
  endtask

  function automatic longint write_errors();
    return g_mem[0].u_mem.write_errors + g_mem[1].u_mem.write_errors;
  endfunction

  task automatic t_mem_write_err();
    int rate;
    longint errors;
    rate = 50;
    void'($value$plusargs("error_pct=%d", rate));
    start_test();
    apb_expect(REG_IRQ_ENABLE, 0, "IRQ_ENABLE after reset");
    apb_expect(REG_IRQ_STATUS, 0, "IRQ_STATUS after reset");
    apb_expect(REG_MEM_WR_ERR_COUNT, 0, "MEM_WR_ERR_COUNT after reset");

    // Errors with the cause disabled set the status but not irq
    set_errors(0, rate);
    write_error_round(0);
    errors = write_errors();
    if (errors == 0) tb_error("no memory write error was injected");
    if (irq_seen) tb_error("irq rose with IRQ_ENABLE at its reset value");
    apb_expect(REG_IRQ_STATUS, IRQ_MEM_WR_ERR, "IRQ_STATUS after write errors");
    apb_expect(REG_MEM_WR_ERR_COUNT, 32'(errors), "MEM_WR_ERR_COUNT after write errors");

    // Enabling the pending cause raises irq, and clearing another bit keeps it
    apb_write(REG_IRQ_ENABLE, IRQ_MEM_WR_ERR);
    apb_expect(REG_IRQ_ENABLE, IRQ_MEM_WR_ERR, "IRQ_ENABLE");
    wait_cycles(2);
    if (!irq) tb_error("irq low with MEM_WR_ERR pending and enabled");
    apb_write(REG_IRQ_STATUS, IRQ_ECC_UNCORR);
    apb_expect(REG_IRQ_STATUS, IRQ_MEM_WR_ERR, "IRQ_STATUS after clearing the other bit");
    wait_cycles(2);
    if (!irq) tb_error("irq dropped when an unrelated status bit was written");
    apb_write(REG_IRQ_STATUS, IRQ_MEM_WR_ERR);
    apb_expect(REG_IRQ_STATUS, 0, "IRQ_STATUS after write-one-to-clear");
    wait_cycles(2);
    if (irq) tb_error("irq high after IRQ_STATUS was cleared");

    // New errors with the cause enabled raise irq again
    irq_seen = 1'b0;
    for (int round = 1; round < 4; round++) write_error_round(round);
    if (write_errors() == errors) tb_error("no memory write error in the enabled rounds");
    if (!irq_seen) tb_error("memory write errors did not raise the interrupt");
    if (!irq) tb_error("irq low with MEM_WR_ERR pending and enabled");
    errors = write_errors();
    apb_expect(REG_MEM_WR_ERR_COUNT, 32'(errors), "MEM_WR_ERR_COUNT after every round");

    // The count loads on write and saturates at 0xFFFF
    apb_write(REG_MEM_WR_ERR_COUNT, 32'h1234_FFFD);
    apb_expect(REG_MEM_WR_ERR_COUNT, 32'h0000_FFFD, "MEM_WR_ERR_COUNT loaded");
    set_errors(0, 100);
    write_error_round(4);
    if (write_errors() - errors < 3) tb_error("fewer than three write errors in the last round");
    apb_expect(REG_MEM_WR_ERR_COUNT, 32'h0000_FFFF, "MEM_WR_ERR_COUNT saturated");
    apb_write(REG_MEM_WR_ERR_COUNT, 0);
    apb_expect(REG_MEM_WR_ERR_COUNT, 0, "MEM_WR_ERR_COUNT cleared");

    // Disabling the cause drops irq while the status stays set
    apb_write(REG_IRQ_ENABLE, 0);
    wait_cycles(2);
    if (irq) tb_error("irq high after IRQ_ENABLE was cleared");
    apb_expect(REG_IRQ_STATUS, IRQ_MEM_WR_ERR, "IRQ_STATUS with the cause disabled");
    apb_write(REG_IRQ_STATUS, '1);
    apb_expect(REG_IRQ_STATUS, 0, "IRQ_STATUS cleared");
    set_errors(0, 0);
    print_stats();
    final_sweep();
  endtask

  // Bit flips in all 16 ways of each line's set, read once by core 1. Every
  // line has a set of its own, so no row is flipped twice.
  task automatic ecc_test(bit double_error);
    longint lines[$];
    int     bit_index;
    int     slice;
    int     set;
    int     beat;
    bit     set_used[int];
    longint corrected[`HYL_NUM_SLICES];
    longint uncorrectable[`HYL_NUM_SLICES];
    longint corrected_events;
    longint events;
    bit [31:0] log_value;
    start_test();
    region++;
    for (int k = 0; k < 16; k++) begin
      do set = $urandom_range((1 << `HYL_SET_W) - 1); while (set_used.exists(set));
      set_used[set] = 1'b1;
      lines.push_back(make_line(k % 8, set, (longint'(1) << 24) | (longint'(region) << 14) | k));
      remember(lines[k]);
    end
    foreach (lines[k]) push(0, make_op(OP_LOAD, lines[k], AFTER_EVICT));
    wait_idle();
    apb_write(REG_IRQ_ENABLE, IRQ_ECC_UNCORR);
    for (int s = 0; s < `HYL_NUM_SLICES; s++) begin
      apb_expect(REG_ECC_COUNT + 12'(8 * s), 0, "ECC_COUNT after reset");
      apb_expect(REG_ECC_LOG + 12'(8 * s), 0, "ECC_LOG after reset");
      corrected[s]     = 0;
      uncorrectable[s] = 0;
    end

    // Corrected counts saturate at 0xFFFF, so line 0's slice starts just below
    if (!double_error) begin
      corrected[slice_of(lines[0])] = 32'hFFFE;
      apb_write(REG_ECC_COUNT + 12'(8 * slice_of(lines[0])), 32'h0000_FFFE);
    end
    apb_write(REG_EVT_COUNT + 12'(4 * EVT_ECC_CORRECTED), 0);
    corrected_events = 0;

    foreach (lines[k]) begin
      slice = slice_of(lines[k]);
      set   = int'(lines[k][`HYL_SET_W-1:0]);
      beat  = k % 2;
      if (double_error) begin
        bit_index = $urandom_range(3) * 64 + $urandom_range(62);
        flip_all_ways(lines[k], beat, bit_index);
        flip_all_ways(lines[k], beat, bit_index + 1);
      end else begin
        flip_all_ways(lines[k], 0, $urandom_range(287));
        flip_all_ways(lines[k], 1, $urandom_range(287));
      end
      push(1, make_op(OP_LOAD, lines[k], AFTER_DROP));
      wait_idle();

      if (double_error) begin
        uncorrectable[slice]++;
        apb_expect(REG_IRQ_STATUS, IRQ_ECC_UNCORR, "IRQ_STATUS after an uncorrectable error");
        if (!irq) tb_error("irq low with ECC_UNCORR pending and enabled");
        // ROW is {set[9:2], way, beat} and BANK is set[1:0], where the way is the
        // replacement's choice
        apb_read(REG_ECC_LOG + 12'(8 * slice), log_value);
        if (!log_value[31] || log_value[17:16] != set[1:0] || log_value[12:5] != set[9:2] ||
            log_value[0] != beat[0] || log_value[30:18] != 0 || log_value[15:13] != 0)
          tb_error($sformatf("ECC_LOG[%0d] = %0h after a double error in set %0h beat %0d",
                             slice, log_value, set, beat));
        if (k % 4 == 0) begin
          apb_write(REG_ECC_LOG + 12'(8 * slice), ECC_LOG_VALID);
          apb_expect(REG_ECC_LOG + 12'(8 * slice), 0, "ECC_LOG VALID after write-one-to-clear",
                     ECC_LOG_VALID);
          apb_write(REG_IRQ_STATUS, IRQ_ECC_UNCORR);
          apb_expect(REG_IRQ_STATUS, 0, "IRQ_STATUS after write-one-to-clear");
          wait_cycles(2);
          if (irq) tb_error("irq high after ECC_UNCORR was cleared");
        end
      end else begin
        corrected[slice] = (corrected[slice] + 2 > 32'hFFFF) ? 32'hFFFF : corrected[slice] + 2;
        corrected_events += 2;
      end
      apb_expect(REG_ECC_COUNT + 12'(8 * slice), 32'(corrected[slice] | uncorrectable[slice] << 16),
                 $sformatf("ECC_COUNT[%0d] after line %0d", slice, k));
    end

    read_event(EVT_ECC_CORRECTED, events);
    if (events != corrected_events)
      tb_error($sformatf("ECC_CORRECTED event count %0d, expected %0d", events, corrected_events));
    if (!double_error) begin
      apb_expect(REG_IRQ_STATUS, 0, "IRQ_STATUS after corrected errors only");
      for (int s = 0; s < `HYL_NUM_SLICES; s++)
        apb_expect(REG_ECC_LOG + 12'(8 * s), 0, "ECC_LOG after corrected errors only");
      if (irq_seen) tb_error("irq rose for corrected errors");
    end
    apb_write(REG_IRQ_ENABLE, 0);
    print_stats();
    if (double_error && l2_stat[1].err_grants != lines.size())
      tb_error($sformatf("%0d of %0d reads of double-error lines carried err",
                         l2_stat[1].err_grants, lines.size()));
    if (!double_error && l2_stat[1].err_grants != 0)
      tb_error("a single-bit error was not corrected");
  endtask

  task automatic t_ecc_single();
    ecc_test(1'b0);
  endtask

  task automatic t_ecc_double();
    ecc_test(1'b1);
  endtask

  task automatic t_reset_mid();
    longint lines[$];
    bit [31:0] value;
    bit slverr;
    for (int c = 0; c < CORES; c++) l2_backpressure(c);
    start_test();
    for (int c = 0; c < CORES; c++) begin
      private_lines(c, 24, lines);
      l2_hot[c] = lines;
    end
    random_traffic(1'b1);
    wait_cycles(2000 + $urandom_range(500));

    // Reset under traffic; the cores and the memory drop everything with the block.
    // The model restarts only once the block and its monitors are in reset.
    @(posedge clk);
    rst <= 1'b1;
    random_traffic(1'b0);
    for (int c = 0; c < CORES; c++) l2_ops[c].delete();
    ref_running = 1'b0;
    repeat (2) @(posedge clk);
    hyl_ref_init(INCLUSIVE, tb_seed + 1, watchdog_bound());
    hyl_ref_io_watch();
    all_lines.delete();
    line_known.delete();
    @(posedge clk);
    rst <= 1'b0;
    ref_running = 1'b1;

    // Every core has a request waiting for its first credit
    for (int c = 0; c < CORES; c++) begin
      private_lines(c, 24, lines);
      l2_hot[c] = lines;
      push(c, make_op(OP_LOAD, lines[0]));
    end
    wait_cycles(20);
    apb_access(1'b0, '0, '0, value, slverr);
    if (init_done) tb_error("initialization ended before the APB access during it");
    wait_init();
    wait_idle();
    for (int c = 0; c < CORES; c++) begin
      if (l2_stat[c].first_request_cycle != l2_stat[c].first_credit_cycle + 1)
        tb_error($sformatf("core %0d: first credit in cycle %0d, first request in cycle %0d", c,
                           l2_stat[c].first_credit_cycle, l2_stat[c].first_request_cycle));
    end

    random_traffic(1'b1);
    wait_cycles(traffic_cycles / 2);
    random_traffic(1'b0);
    wait_idle();
    print_stats();
    final_sweep();
  endtask

  task automatic t_random_init();
    longint lines[$];
    start_test();
    for (int c = 0; c < CORES; c++) begin
      private_lines(c, 16, lines);
      l2_hot[c] = lines;
    end
    random_traffic(1'b1);
    wait_cycles(traffic_cycles / 4);
    random_traffic(1'b0);
    wait_idle();
    print_stats();
    final_sweep();
  endtask

  // Re-reads of lines the core itself dropped silently must not snoop it
  task automatic t_stale_own_bit();
    longint lines[$];
    start_test();
    private_lines(0, 16, lines);
    foreach (lines[k]) begin
      // Odd lines: core 0 takes F from core 1's E copy before dropping it
      if (k % 2 == 1) begin
        push(1, make_op(OP_LOAD, lines[k]));
        wait_idle();
      end
      push(0, make_op(OP_LOAD, lines[k], AFTER_DROP));
      wait_idle();
      push(0, make_op(OP_LOAD, lines[k], AFTER_DROP));
      wait_idle();
      push(0, make_op(OP_LOAD, lines[k]));
      wait_idle();
      push(0, make_op(OP_EVICT, lines[k]));
      wait_idle();
      push(0, make_op(OP_STORE, lines[k]));
      wait_idle();
    end
    print_stats();
    if (l2_stat[0].snoops != 0)
      tb_error($sformatf("core 0 received %0d snoops for lines only it re-read",
                         l2_stat[0].snoops));
    final_sweep();
  endtask

  // Every fill is followed by an EvictClean, so responses crowd the port
  task automatic t_compack_class();
    real percent;
    longint worst;
    hit_bandwidth(AFTER_EVICT, percent);
    worst = 0;
    for (int c = 0; c < CORES; c++) begin
      if (l2_stat[c].srsp_credit_max > worst) worst = l2_stat[c].srsp_credit_max;
    end
    $display("MEASURE compack_class_hit_bw_pct=%0.1f", percent);
    $display("MEASURE compack_credit_max_cycles=%0d", worst);
    if (worst > 64)
      tb_error($sformatf("a snoop-response credit took %0d cycles to return", worst));
    if (percent < UNIFORM_HIT_TARGET)
      tb_error($sformatf("hit bandwidth with noisy evictions %0.1f%%, target %0.1f%%", percent,
                         UNIFORM_HIT_TARGET));
  endtask

  // Register map: reset values, read and write, refused writes, counters under traffic
  task automatic t_apb_regs();
    bit [11:0] unmapped[$];
    longint lines[$];
    longint counts[8];
    longint after[8];
    longint reads_start;
    longint writes_start;
    longint snoops_start;
    longint writebacks_start;
    longint evictions_start;
    longint requests_start;
    longint value;
    longint writebacks;
    start_test();

    // Reset values
    apb_expect(REG_ID, ID_VALUE, "ID");
    for (int c = 0; c < 4; c++) apb_expect(REG_COS_MASK + 12'(4 * c), 32'h0000_FFFF, "COS_MASK reset");
    apb_expect(REG_IO_MASK, 32'h3, "IO_MASK reset");
    apb_expect(REG_REPL_MODE, 32'h2, "REPL_MODE reset");
    apb_expect(REG_IRQ_STATUS, 0, "IRQ_STATUS reset");
    apb_expect(REG_IRQ_ENABLE, 0, "IRQ_ENABLE reset");
    for (int a = REG_MAINT_FIRST; a <= REG_MAINT_LAST; a += 4)
      apb_expect(12'(a), 0, "maintenance register");
    apb_expect(REG_MEM_WR_ERR_COUNT, 0, "MEM_WR_ERR_COUNT reset");
    for (int e = 0; e < 8; e++) apb_expect(REG_EVT_COUNT + 12'(4 * e), 0, "EVT_COUNT reset");
    for (int s = 0; s < `HYL_NUM_SLICES; s++) begin
      apb_expect(REG_ECC_COUNT + 12'(8 * s), 0, "ECC_COUNT reset");
      apb_expect(REG_ECC_LOG + 12'(8 * s), 0, "ECC_LOG reset");
    end

    // Writable fields, with reserved bits reading zero
    for (int c = 0; c < 4; c++) begin
      apb_write(REG_COS_MASK + 12'(4 * c), 32'hABCD_0000 | 32'(16'h1 << (c * 3)));
      apb_expect(REG_COS_MASK + 12'(4 * c), 32'(16'h1 << (c * 3)), "COS_MASK written");
    end
    apb_write(REG_IO_MASK, 32'h0000_8001);
    apb_expect(REG_IO_MASK, 32'h8001, "IO_MASK with two ways");
    apb_write(REG_IO_MASK, 32'hFFFF_0000 | 32'h0010);
    apb_expect(REG_IO_MASK, 32'h0010, "IO_MASK with one way");
    for (int m = 0; m < 3; m++) begin
      apb_write(REG_REPL_MODE, 32'hFFFF_FFF0 | 32'(m));
      apb_expect(REG_REPL_MODE, 32'(m), "REPL_MODE written");
    end
    apb_write(REG_IRQ_ENABLE, '1);
    apb_expect(REG_IRQ_ENABLE, 32'h7, "IRQ_ENABLE written");
    wait_cycles(2);
    if (irq) tb_error("irq high with both causes enabled and none pending");
    apb_write(REG_IRQ_ENABLE, 0);
    apb_write(REG_IRQ_STATUS, '1);
    apb_expect(REG_IRQ_STATUS, 0, "IRQ_STATUS after clearing nothing");
    apb_write(REG_MEM_WR_ERR_COUNT, 32'hDEAD_BEEF);
    apb_expect(REG_MEM_WR_ERR_COUNT, 32'h0000_BEEF, "MEM_WR_ERR_COUNT written");
    apb_write(REG_MEM_WR_ERR_COUNT, 0);
    for (int e = 0; e < 8; e++) begin
      apb_write(REG_EVT_COUNT + 12'(4 * e), 32'h1357_0000 + 32'(e));
      apb_expect(REG_EVT_COUNT + 12'(4 * e), 32'h1357_0000 + 32'(e), "EVT_COUNT written");
      apb_write(REG_EVT_COUNT + 12'(4 * e), 0);
    end
    for (int s = 0; s < `HYL_NUM_SLICES; s++) begin
      apb_write(REG_ECC_COUNT + 12'(8 * s), 32'h0005_0007 + 32'(s));
      apb_expect(REG_ECC_COUNT + 12'(8 * s), 32'h0005_0007 + 32'(s), "ECC_COUNT written");
      apb_write(REG_ECC_COUNT + 12'(8 * s), 0);
      apb_write(REG_ECC_LOG + 12'(8 * s), '1);
      apb_expect(REG_ECC_LOG + 12'(8 * s), 0, "ECC_LOG after a write");
    end

    // Refused writes leave the register as it was
    apb_write(REG_COS_MASK + 4, 32'h00F0);
    apb_write(REG_COS_MASK + 4, 32'h0000, 1'b1);
    apb_write(REG_COS_MASK + 4, 32'hFFFF_0000, 1'b1);
    apb_expect(REG_COS_MASK + 4, 32'h00F0, "COS_MASK after refused writes");
    apb_write(REG_IO_MASK, 32'h0000, 1'b1);
    apb_write(REG_IO_MASK, 32'h0007, 1'b1);
    apb_write(REG_IO_MASK, 32'hFFFF, 1'b1);
    apb_write(REG_IO_MASK, 32'h0111, 1'b1);
    apb_expect(REG_IO_MASK, 32'h0010, "IO_MASK after refused writes");
    apb_write(REG_REPL_MODE, 32'h1);
    apb_write(REG_REPL_MODE, 32'h3, 1'b1);
    apb_write(REG_REPL_MODE, 32'hFFFF_FFFF, 1'b1);
    apb_expect(REG_REPL_MODE, 32'h1, "REPL_MODE after refused writes");
    apb_write(REG_ID, 32'h0, 1'b1);
    apb_expect(REG_ID, ID_VALUE, "ID after a refused write");

    // Maintenance operands read back bar the reserved HI bits, a control write
    // without START keeps OP and MODE only, and an idle status clears nothing
    for (int a = REG_MAINT_FIRST + 8; a <= REG_MAINT_LAST; a += 4) begin
      apb_write(12'(a), '1);
      apb_expect(12'(a), (a == 12'h054 || a == 12'h05C) ? 32'h3FF : '1, "maintenance operand written");
      apb_write(12'(a), 0);
    end
    apb_write(REG_MAINT_FIRST, 32'hFFFF_FFFE);
    apb_expect(REG_MAINT_FIRST, 32'h6, "MAINT_CTRL without START");
    apb_write(REG_MAINT_FIRST, 0);
    apb_write(REG_MAINT_FIRST + 4, '1);
    apb_expect(REG_MAINT_FIRST + 4, 0, "MAINT_STATUS after a write while idle");

    // Unmapped and misaligned addresses: PSLVERR, zero data, nothing written
    unmapped = '{12'h004, 12'h008, 12'h00C, 12'h028, 12'h02C, 12'h038, 12'h03C, 12'h064,
                 12'h07C, 12'h0A0, 12'h0FC, 12'h140, 12'h200, 12'h800, 12'hFFC};
    for (int o = 0; o < 4; o++) begin
      unmapped.push_back(REG_COS_MASK + 12'(4 * o) + 12'(1 + o % 3));
      unmapped.push_back(REG_EVT_COUNT + 12'(4 * o) + 12'(1 + o % 3));
    end
    unmapped.push_back(REG_ID + 12'h2);
    unmapped.push_back(REG_IRQ_ENABLE + 12'h1);
    unmapped.push_back(REG_ECC_LOG + 12'h3);
    foreach (unmapped[k]) begin
      bit [31:0] data;
      apb_read(unmapped[k], data, 1'b1);
      if (data != 0) tb_error($sformatf("unmapped read of %0h returned %0h", unmapped[k], data));
      apb_write(unmapped[k], 32'h0000_0001, 1'b1);
    end
    apb_expect(REG_COS_MASK, 32'h0001, "COS_MASK[0] after misaligned writes");
    apb_expect(REG_COS_MASK + 4, 32'h00F0, "COS_MASK[1] after misaligned writes");
    apb_expect(REG_COS_MASK + 8, 32'h0040, "COS_MASK[2] after misaligned writes");
    apb_expect(REG_COS_MASK + 12, 32'h0200, "COS_MASK[3] after misaligned writes");
    apb_expect(REG_IRQ_ENABLE, 0, "IRQ_ENABLE after a misaligned write");
    for (int e = 0; e < 4; e++) apb_expect(REG_EVT_COUNT + 12'(4 * e), 0, "EVT_COUNT after misaligned writes");

    // Back to the reset configuration for the traffic
    for (int c = 0; c < 4; c++) apb_write(REG_COS_MASK + 12'(4 * c), 32'hFFFF);
    apb_write(REG_IO_MASK, 32'h3);
    apb_write(REG_REPL_MODE, 32'h2);

    // Counters against the testbench's own counts: loads that miss, then hit
    for (int e = 0; e < 8; e++) apb_write(REG_EVT_COUNT + 12'(4 * e), 0);
    reads_start = memory_reads();
    private_lines(0, 24, lines);
    foreach (lines[k]) push(0, make_op(OP_LOAD, lines[k], AFTER_EVICT));
    wait_idle();
    foreach (lines[k]) push(1, make_op(OP_LOAD, lines[k], AFTER_DROP));
    wait_idle();
    for (int e = 0; e < 8; e++) read_event(e, after[e]);
    if (after[EVT_READ_MISS] != 24 || after[EVT_READ_HIT] != 24)
      tb_error($sformatf("24 misses and 24 hits counted as %0d and %0d", after[EVT_READ_MISS],
                         after[EVT_READ_HIT]));
    if (after[EVT_MEM_READ] != memory_reads() - reads_start)
      tb_error($sformatf("MEM_READ counted %0d of %0d memory reads", after[EVT_MEM_READ],
                         memory_reads() - reads_start));
    if (after[EVT_SNOOP] != 0 || after[EVT_WRITE_BACK] != 0 || after[EVT_ECC_CORRECTED] != 0)
      tb_error($sformatf("loads with EvictClean counted %0d snoops, %0d WriteBacks, %0d ECC corrections",
                         after[EVT_SNOOP], after[EVT_WRITE_BACK], after[EVT_ECC_CORRECTED]));

    // Random shared traffic, where every counter the testbench can count must match
    for (int e = 0; e < 8; e++) apb_write(REG_EVT_COUNT + 12'(4 * e), 0);
    reads_start      = memory_reads();
    writes_start     = memory_writes();
    snoops_start     = sum_stat("snoops");
    writebacks_start = sum_stat("writebacks");
    evictions_start  = sum_stat("evictions");
    requests_start   = sum_stat("requests");
    set_lines($urandom_range(7), $urandom_range((1 << `HYL_SET_W) - 1), 24, lines);
    for (int c = 0; c < CORES; c++) begin
      l2_backpressure(c);
      l2_cfg[c].cos = 0;
      l2_hot[c] = lines;
    end
    random_traffic(1'b1);
    wait_cycles(traffic_cycles / 4);
    random_traffic(1'b0);
    wait_idle();
    for (int e = 0; e < 8; e++) read_event(e, counts[e]);
    if (counts[EVT_MEM_READ] != memory_reads() - reads_start)
      tb_error($sformatf("MEM_READ counted %0d of %0d memory reads", counts[EVT_MEM_READ],
                         memory_reads() - reads_start));
    if (counts[EVT_MEM_WRITE] != memory_writes() - writes_start)
      tb_error($sformatf("MEM_WRITE counted %0d of %0d memory writes", counts[EVT_MEM_WRITE],
                         memory_writes() - writes_start));
    if (counts[EVT_SNOOP] != sum_stat("snoops") - snoops_start)
      tb_error($sformatf("SNOOP counted %0d of %0d snoops", counts[EVT_SNOOP],
                         sum_stat("snoops") - snoops_start));
    if (counts[EVT_WRITE_BACK] != sum_stat("writebacks") - writebacks_start)
      tb_error($sformatf("WRITE_BACK counted %0d of %0d WriteBacks (%0d evictions in all)",
                         counts[EVT_WRITE_BACK], sum_stat("writebacks") - writebacks_start,
                         sum_stat("evictions") - evictions_start));
    if (counts[EVT_READ_HIT] + counts[EVT_READ_MISS] == 0 ||
        counts[EVT_READ_HIT] + counts[EVT_READ_MISS] > sum_stat("requests") - requests_start)
      tb_error($sformatf("%0d hits and %0d misses for %0d requests", counts[EVT_READ_HIT],
                         counts[EVT_READ_MISS], sum_stat("requests") - requests_start));

    // The counters wrap at 2^32
    apb_write(REG_EVT_COUNT + 12'(4 * EVT_MEM_READ), 32'hFFFF_FFF8);
    reads_start = memory_reads();
    private_lines(2, 16, lines);
    foreach (lines[k]) push(2, make_op(OP_LOAD, lines[k], AFTER_DROP));
    wait_idle();
    read_event(EVT_MEM_READ, value);
    if (value != (32'hFFFF_FFF8 + memory_reads() - reads_start) % (longint'(1) << 32))
      tb_error($sformatf("MEM_READ from FFFFFFF8 after %0d reads is %0h",
                         memory_reads() - reads_start, value));
    print_stats();
    final_sweep();
  endtask

  // I/O port

  task automatic wait_io_idle(longint limit = 100000);
    wait_idle(limit);
  endtask

  function automatic longint addr_of(longint line, int offset = 0);
    return (line << 6) + longint'(offset);
  endfunction

  // Every shape of the specification's examples, narrow sizes, exclusives and refusals
  task automatic io_read_shapes(longint lines[$]);
    u_io.read(1, addr_of(lines[0]), 1, 5);
    u_io.read(2, addr_of(lines[1], 'h38), 7, 2);
    u_io.read(3, addr_of(lines[2], 'h20), 3, 5, 2);
    u_io.read(4, addr_of(lines[3], 'h24), 15, 2, 2);
    u_io.read(5, addr_of(lines[4], 'h3), 20, 0);
    u_io.read(6, addr_of(lines[5], 'h6), 30, 1);
    u_io.read(7, addr_of(lines[6], 'h8), 9, 3);
    u_io.read(8, addr_of(lines[7], 'h10), 5, 4);
    u_io.read(9, addr_of(lines[8], 'h30), 7, 4, 2);
    u_io.read(10, addr_of(lines[9], 'h0), 3, 5, 1, 1'b1);
    u_io.read(11, addr_of(lines[10], 'h11), 2, 5);
    // Refused: FIXED, reserved type, oversize, bad WRAP length, unaligned WRAP
    u_io.read(12, addr_of(lines[11]), 3, 5, 0);
    u_io.read(13, addr_of(lines[11]), 1, 5, 3);
    u_io.read(14, addr_of(lines[11]), 0, 6);
    u_io.read(15, addr_of(lines[11]), 2, 5, 2);
    u_io.read(16, addr_of(lines[11], 'h2), 3, 2, 2);
  endtask

  task automatic t_io_read();
    longint lines[$];
    longint held[$];
    longint requests_before;
    start_test();

    // Lines nobody holds, read in every shape twice, several IDs in flight
    private_lines(0, 12, lines);
    io_read_shapes(lines);
    wait_io_idle();
    io_read_shapes(lines);
    wait_io_idle();
    if (u_io.refused_bursts != 10) tb_error("refused reads not issued");

    // Lines held by cores: M (SnpOnce returns current data and the owner keeps M),
    // E, and S with F
    private_lines(0, 12, held);
    for (int k = 0; k < 12; k++) begin
      case (k % 3)
        0: push(k % 4, make_op(OP_STORE, held[k]));
        1: push(k % 4, make_op(OP_LOAD, held[k]));
        default: begin
          push(k % 4, make_op(OP_LOAD, held[k]));
          push(k % 4, make_op(OP_WAIT_IDLE));
          push((k + 1) % 4, make_op(OP_LOAD, held[k]));
        end
      endcase
    end
    wait_idle();
    requests_before = sum_stat("requests");
    foreach (held[k]) u_io.read(k, addr_of(held[k]), 1, 5);
    wait_io_idle();
    if (sum_stat("snoops_once") < 8)
      tb_error($sformatf("%0d SnpOnce for 8 lines held E or M", sum_stat("snoops_once")));
    if (sum_stat("once_on_m") < 4)
      tb_error($sformatf("%0d SnpOnce reached a line in M, 4 expected", sum_stat("once_on_m")));

    // The owners still hold M: a second store needs no request
    for (int k = 0; k < 12; k += 3) push(k % 4, make_op(OP_STORE, held[k]));
    wait_idle();
    if (sum_stat("requests") != requests_before)
      tb_error("an owner lost its M copy to an I/O read");

    // A store racing the read of an M line, at a sweep of offsets
    for (int k = 0; k < 12; k += 3) begin
      for (int offset = 0; offset < 24; offset += 3) begin
        push(k % 4, make_op(OP_DELAY, 0, AFTER_KEEP, 1'b0, offset));
        push(k % 4, make_op(OP_STORE, held[k]));
        u_io.read(k, addr_of(held[k]), 1, 5);
        wait_idle();
      end
    end

    // Random reads while the cores work on the same lines
    foreach (held[k]) lines.push_back(held[k]);
    u_io.hot       = lines;
    u_io.write_pct = 0;
    u_io.refused_pct = 5;
    u_io.rready_pct  = 60;
    for (int c = 0; c < CORES; c++) begin
      l2_backpressure(c);
      l2_hot[c] = lines;
    end
    random_traffic(1'b1);
    u_io.random_on = 1'b1;
    wait_cycles(traffic_cycles / 2);
    u_io.random_on = 1'b0;
    random_traffic(1'b0);
    wait_io_idle();
    u_io.print_stats();
    print_stats();
    final_sweep();
  endtask

  // Lines held by cores in M, E, and S with F, from cores 0 to 3
  task automatic hold_lines(longint lines[$]);
    foreach (lines[k]) begin
      case (k % 3)
        0: push(k % 4, make_op(OP_STORE, lines[k]));
        1: push(k % 4, make_op(OP_LOAD, lines[k]));
        default: begin
          push(k % 4, make_op(OP_LOAD, lines[k]));
          push(k % 4, make_op(OP_WAIT_IDLE));
          push((k + 1) % 4, make_op(OP_LOAD, lines[k]));
        end
      endcase
    end
    wait_idle();
  endtask

  // Reads of whole lines, checked against the model
  task automatic io_read_back(longint lines[$], int id = 0);
    foreach (lines[k]) u_io.read(id, addr_of(lines[k]), 1, 5);
    wait_io_idle();
  endtask

  // Random I/O and core traffic on the same lines
  task automatic io_random_phase(longint lines[$], int write_pct, int full_pct, int ids);
    u_io.hot           = lines;
    u_io.write_pct     = write_pct;
    u_io.full_line_pct = full_pct;
    u_io.id_count      = ids;
    u_io.refused_pct   = 3;
    u_io.bready_pct    = 60;
    u_io.rready_pct    = 60;
    for (int c = 0; c < CORES; c++) begin
      l2_backpressure(c);
      l2_hot[c] = lines;
    end
    random_traffic(1'b1);
    u_io.random_on = 1'b1;
    wait_cycles(traffic_cycles / 2);
    u_io.random_on = 1'b0;
    random_traffic(1'b0);
    wait_io_idle();
  endtask

  task automatic t_io_write_full();
    longint lines[$];
    longint held[$];
    start_test();

    // Whole lines in every shape that strobes all 64 bytes
    private_lines(0, 8, lines);
    u_io.write(1, addr_of(lines[0]), 1, 5);
    u_io.write(2, addr_of(lines[1]), 3, 4);
    u_io.write(3, addr_of(lines[2]), 7, 3);
    u_io.write(4, addr_of(lines[3]), 15, 2);
    u_io.write(5, addr_of(lines[4], 'h20), 1, 5, 2);
    u_io.write(6, addr_of(lines[5]), 7, 5);
    u_io.write(7, addr_of(lines[6]), 15, 2, 2);
    u_io.write(8, addr_of(lines[7]), 3, 5, 2, 1'b1);
    wait_io_idle();
    if (u_io.full_line_writes != u_io.line_writes)
      tb_error("a directed full-line write was not full");
    io_read_back(lines, 9);
    foreach (lines[k]) push(k % CORES, make_op(OP_LOAD, lines[k], AFTER_DROP));
    wait_idle();

    // Lines held M, E, S and F lose every private copy, then are read again
    private_lines(0, 12, held);
    hold_lines(held);
    foreach (held[k]) u_io.write(k % 4, addr_of(held[k]), 1, 5);
    wait_io_idle();
    foreach (held[k]) push((k + 2) % CORES, make_op(OP_LOAD, held[k]));
    wait_idle();

    // Stores racing the writes, at a sweep of offsets
    for (int offset = 0; offset < 24; offset += 2) begin
      push(0, make_op(OP_DELAY, 0, AFTER_KEEP, 1'b0, offset));
      push(0, make_op(OP_STORE, held[offset % 12]));
      u_io.write(1, addr_of(held[offset % 12]), 1, 5);
      wait_io_idle();
    end

    foreach (held[k]) lines.push_back(held[k]);
    io_random_phase(lines, 70, 100, 4);
    u_io.print_stats();
    print_stats();
    final_sweep();
  endtask

  task automatic t_io_write_partial();
    longint lines[$];
    longint held[$];
    io_burst_t burst;
    start_test();

    // Partial shapes: bytes, unaligned narrow beats, two operations on one
    // line, no strobe at all, strobes outside the beat's lanes
    private_lines(0, 12, lines);
    u_io.write(1, addr_of(lines[0], 'h5), 0, 0);
    u_io.write(2, addr_of(lines[1], 'h13), 5, 2);
    u_io.write(3, addr_of(lines[2], 'h24), 15, 2, 2);
    u_io.write(4, addr_of(lines[3], 'h38), 7, 2);
    burst = u_io.make_burst(1'b1, 5, addr_of(lines[4]), 1, 5);
    burst.strb[0] = '0;
    burst.strb[1] = '0;
    u_io.push(burst);
    burst = u_io.make_burst(1'b1, 6, addr_of(lines[5], 'h8), 3, 3);
    burst.strb[1] = 32'h0000_00F0;
    burst.strb[2] = 32'h0F00_0000;
    u_io.push(burst);
    burst = u_io.make_burst(1'b1, 7, addr_of(lines[6]), 1, 5);
    burst.strb[0] = 32'hA5A5_5A5A;
    burst.strb[1] = 32'h8000_0001;
    u_io.push(burst);
    u_io.write(8, addr_of(lines[7], 'h30), 7, 3, 2);
    u_io.write(9, addr_of(lines[8], 'h1), 62, 0);
    // Refused writes drop their data
    u_io.write(10, addr_of(lines[9]), 1, 5, 0);
    u_io.write(11, addr_of(lines[10], 'h4), 3, 3, 2);
    u_io.write(12, addr_of(lines[11]), 2, 5, 2);
    wait_io_idle();
    io_read_back(lines, 13);
    foreach (lines[k]) push(k % CORES, make_op(OP_LOAD, lines[k], AFTER_DROP));
    wait_idle();

    // A partial write to a line held M merges into the owner's dirty data.
    // Lines held E, S and F just lose their copies.
    private_lines(0, 12, held);
    hold_lines(held);
    foreach (held[k]) begin
      burst = u_io.make_burst(1'b1, k % 4, addr_of(held[k], 'h10), 3, 3);
      burst.strb[0] = 32'h0000_FF00;
      burst.strb[3] = 32'h00FF_0000;
      u_io.push(burst);
    end
    wait_io_idle();
    if (sum_stat("snoops_on_m") < 4) tb_error("no partial write met a line held M");
    foreach (held[k]) push((k + 2) % CORES, make_op(OP_LOAD, held[k]));
    wait_idle();

    // The owner stores again at a sweep of offsets around the write
    for (int offset = 0; offset < 24; offset++) begin
      push(offset % 4, make_op(OP_STORE, held[offset % 12]));
      push(offset % 4, make_op(OP_WAIT_IDLE));
      push(offset % 4, make_op(OP_DELAY, 0, AFTER_KEEP, 1'b0, offset));
      push(offset % 4, make_op(OP_STORE, held[offset % 12]));
      burst = u_io.make_burst(1'b1, 1, addr_of(held[offset % 12], 8 * (offset % 8)), 0, 3);
      u_io.push(burst);
      wait_io_idle();
    end

    foreach (held[k]) lines.push_back(held[k]);
    io_random_phase(lines, 70, 0, 4);
    u_io.print_stats();
    print_stats();
    final_sweep();
  endtask

  // Writes with one ID become visible in the order of their data
  task automatic t_io_order();
    longint lines[$];
    longint own[$];
    longint polled;
    start_test();
    private_lines(0, 12, lines);

    // One ID, many writes of one line, full and partial, while a core polls it
    polled = lines[0];
    for (int k = 0; k < 16; k++) begin
      if (k % 2 == 0) u_io.write(1, addr_of(polled), 1, 5);
      else u_io.write(1, addr_of(polled, 4 * k), 0, 2);
    end
    for (int k = 0; k < 24; k++) begin
      push(2, make_op(OP_LOAD, polled, AFTER_DROP));
      push(2, make_op(OP_DELAY, 0, AFTER_KEEP, 1'b0, 6));
    end
    wait_io_idle();
    io_read_back(lines[0:0], 2);

    // Several IDs interleaved, each on lines of its own. A burst over two
    // lines follows the single-line writes of each ID.
    for (int round = 0; round < 6; round++) begin
      for (int id = 0; id < 4; id++) begin
        own = lines[1+2*id:2+2*id];
        u_io.write(16 + id, addr_of(own[round % 2], 8 * round), 1, 3);
        if (round % 3 == 2) u_io.write(16 + id, addr_of(own[0], 'h20), 3, 5);
      end
    end
    wait_io_idle();
    io_read_back(lines, 3);

    // A read accepted after the B of a write sees it, for each ID
    for (int k = 0; k < 8; k++) begin
      u_io.write(k % 3, addr_of(lines[k], 'h4), 0, 2);
      wait_io_idle();
      u_io.read(7, addr_of(lines[k]), 1, 5);
      wait_io_idle();
    end

    // Random writes of two IDs on a few lines, so writes of one ID meet on a line
    io_random_phase(lines[0:3], 80, 20, 2);
    u_io.print_stats();
    print_stats();
    final_sweep();
  endtask

  // I/O reads and writes against core misses on one hot set with two I/O ways
  task automatic t_io_mixed();
    longint lines[$];
    int slice;
    int set;
    start_test();
    slice = $urandom_range(7);
    set   = $urandom_range((1 << `HYL_SET_W) - 1);
    apb_write(REG_IO_MASK, 32'h0000_0300);
    apb_expect(REG_IO_MASK, 32'h0000_0300, "IO_MASK");
    set_lines(slice, set, 20, lines);
    for (int c = 0; c < CORES; c++) l2_cfg[c].cos = -1;
    io_random_phase(lines, 60, 30, 6);
    u_io.print_stats();
    print_stats();
    final_sweep();
  endtask

  // A victim's back-invalidation meets an Upgrade of the victim line. The
  // LLC victim comes from a one-way class mask, the filter victim from
  // thirteen shared lines of one set.
  task automatic t_backinv_upgrade();
    longint pair[$];
    longint lines[$];
    int slice;
    int set;
    start_test();
    slice = $urandom_range(7);
    set   = $urandom_range((1 << `HYL_SET_W) - 14);

    // LLC victim: core 3's miss of Y takes the only way, which holds X
    apb_write(REG_COS_MASK, 32'h0001);
    for (int k = 0; k < 24; k++) begin
      set_lines(slice, set, 2, pair);
      push(1, make_op(OP_LOAD, pair[0]));
      push(1, make_op(OP_WAIT_IDLE));
      push(2, make_op(OP_DELAY, 0, AFTER_KEEP, 1'b0, 40));
      push(2, make_op(OP_LOAD, pair[0]));
      wait_idle();
      push(3, make_op(OP_DELAY, 0, AFTER_KEEP, 1'b0, k));
      push(3, make_op(OP_LOAD, pair[1]));
      push(1, make_op(OP_DELAY, 0, AFTER_KEEP, 1'b0, 8));
      push(1, make_op(OP_STORE, pair[0]));
      wait_idle();
    end
    if (INCLUSIVE && sum_stat("snoops_on_pinned") == 0)
      tb_error("no LLC victim's snoop met an Upgrade in flight");
    $display("LLC victims: %0d snoops met an Upgrade, %0d Upgrades answered with data",
             sum_stat("snoops_on_pinned"), sum_stat("upgrade_data"));
    apb_write(REG_COS_MASK, 32'hFFFF);

    // Filter victim: twelve lines shared by cores 1 and 2 fill a filter set,
    // core 3 reads a thirteenth while core 1 upgrades all twelve
    for (int round = 0; round < 12; round++) begin
      set_lines(slice, set + 1 + round, 13, lines);
      for (int k = 0; k < 12; k++) begin
        push(1, make_op(OP_LOAD, lines[k]));
        push(2, make_op(OP_DELAY, 0, AFTER_KEEP, 1'b0, 40));
        push(2, make_op(OP_LOAD, lines[k]));
      end
      wait_idle();
      push(3, make_op(OP_DELAY, 0, AFTER_KEEP, 1'b0, 2 * round));
      push(3, make_op(OP_LOAD, lines[12]));
      for (int k = 0; k < 12; k++) push(1, make_op(OP_STORE, lines[k]));
      wait_idle();
    end
    print_stats();
    $display("all victims: %0d snoops met an Upgrade, %0d Upgrades answered with data",
             sum_stat("snoops_on_pinned"), sum_stat("upgrade_data"));
    if (!INCLUSIVE && sum_stat("snoops_on_pinned") == 0)
      tb_error("no filter victim's snoop met an Upgrade in flight");
    final_sweep();
  endtask

  // Directed tests of the protocol models' counterexamples (dv/tests/cases)

  task automatic wait_grants(int core, longint count, string what, longint limit = 20000);
    longint start;
    start = cycle;
    while (l2_stat[core].grants < count) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        tb_error($sformatf("%s: core %0d got no grant within %0d cycles", what, core, limit));
        return;
      end
    end
  endtask

  task automatic wait_io(string what, longint limit = 20000);
    longint start;
    start = cycle;
    while (!u_io.idle()) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        tb_error($sformatf("%s: I/O port still busy after %0d cycles", what, limit));
        return;
      end
    end
  endtask

  function automatic void hold_memory_reads(bit hold);
    g_mem[0].u_mem.hold_reads = hold;
    g_mem[1].u_mem.hold_reads = hold;
    g_mem[0].u_mem.release_reads = 0;
    g_mem[1].u_mem.release_reads = 0;
  endfunction

  function automatic int read_position(longint line);
    foreach (g_mem[0].u_mem.read_order[k]) if (g_mem[0].u_mem.read_order[k] == line) return k;
    foreach (g_mem[1].u_mem.read_order[k]) if (g_mem[1].u_mem.read_order[k] == line) return k;
    return -1;
  endfunction

  function automatic void fail_next_read(longint line);
    if (slice_of(line) < `HYL_SLICES_PER_PORT) g_mem[0].u_mem.fail_next_read[line] = 1'b1;
    else g_mem[1].u_mem.fail_next_read[line] = 1'b1;
  endfunction

  function automatic void release_one_read(int slice);
    if (slice < `HYL_SLICES_PER_PORT) g_mem[0].u_mem.release_reads++;
    else g_mem[1].u_mem.release_reads++;
  endfunction

  // A's WriteBack waits while the victim's SnpInv is answered from A's writeback buffer
  task automatic t_model_wb_buffer_dirty_flag();
    longint lines[$];
    longint hits;
    start_test();
    apb_write(REG_COS_MASK, 32'h0001);
    apb_write(REG_COS_MASK + 4, 32'hFFFE);
    l2_cfg[2].cos = 1;
    for (int round = 0; round < 4; round++) begin
      set_lines($urandom_range(7), $urandom_range((1 << `HYL_SET_W) - 1), 13, lines);
      hits = l2_stat[0].wb_buffer_hits;
      push(0, make_op(OP_STORE, lines[0]));
      wait_idle();
      // Core C fills the rest of X's filter set, so X's entry is the oldest
      for (int k = 2; k < 13; k++) push(2, make_op(OP_LOAD, lines[k]));
      wait_idle();
      l2_cfg[0].hold_evictions = 1'b1;
      push(0, make_op(OP_EVICT, lines[0], AFTER_KEEP, 1'b1));
      wait_cycles(20);
      push(1, make_op(OP_LOAD, lines[1]));
      wait_grants(1, l2_stat[1].grants + 1, "B's read of Y");
      wait_cycles(20);
      l2_cfg[0].hold_evictions = 1'b0;
      wait_idle();
      push(2, make_op(OP_LOAD, lines[0], AFTER_DROP));
      wait_idle();
      if (l2_stat[0].wb_buffer_hits == hits)
        tb_error($sformatf("round %0d: the victim's snoop did not reach A's writeback buffer", round));
    end
    print_stats();
    final_sweep();
  endtask

  // A SnpOnce answer never changes presence, also when A later stores silently
  task automatic t_model_snponce_owner_presence();
    longint lines[$];
    longint requests;
    start_test();
    private_lines(0, 8, lines);
    foreach (lines[k]) begin
      push(0, make_op(OP_LOAD, lines[k]));
      wait_idle();
      u_io.read(k, addr_of(lines[k]), 1, 5);
      wait_idle();
      requests = l2_stat[0].requests;
      push(0, make_op(OP_STORE, lines[k]));
      wait_idle();
      if (l2_stat[0].requests != requests) tb_error("A lost its E copy to the I/O read");
      push(1, make_op(OP_LOAD, lines[k]));
      wait_idle();
    end
    if (l2_stat[0].snoops_once < lines.size())
      tb_error($sformatf("%0d SnpOnce for %0d I/O reads of owned lines", l2_stat[0].snoops_once,
                         lines.size()));
    print_stats();
    final_sweep();
  endtask

  // The owner's WriteBack waits while an I/O read's SnpOnce is answered from the buffer
  task automatic t_model_snponce_writeback_buffer();
    longint lines[$];
    longint hits;
    start_test();
    private_lines(1, 8, lines);
    foreach (lines[k]) begin
      hits = l2_stat[1].wb_buffer_hits;
      push(1, make_op(OP_STORE, lines[k]));
      wait_idle();
      l2_cfg[1].hold_evictions = 1'b1;
      push(1, make_op(OP_EVICT, lines[k], AFTER_KEEP, 1'b1));
      wait_cycles(10);
      u_io.read(k, addr_of(lines[k]), 1, 5);
      wait_io("I/O read of a line in a writeback buffer");
      l2_cfg[1].hold_evictions = 1'b0;
      wait_idle();
      push(0, make_op(OP_LOAD, lines[k]));
      wait_idle();
      if (l2_stat[1].wb_buffer_hits == hits)
        tb_error($sformatf("line %0h: SnpOnce did not reach the writeback buffer", lines[k]));
    end
    print_stats();
    final_sweep();
  endtask

  // B's miss back-invalidates A's M copy of X and then fails its memory read
  task automatic t_model_victim_fill_read_error();
    longint lines[$];
    longint snoops;
    start_test();
    apb_write(REG_COS_MASK, 32'h0001);
    for (int round = 0; round < 4; round++) begin
      set_lines($urandom_range(7), $urandom_range((1 << `HYL_SET_W) - 1), 2, lines);
      push(0, make_op(OP_STORE, lines[0]));
      wait_idle();
      snoops = l2_stat[0].snoops_on_m;
      fail_next_read(lines[1]);
      push(1, make_op(OP_LOAD, lines[1]));
      wait_idle();
      push(2, make_op(OP_LOAD, lines[0], AFTER_DROP));
      wait_idle();
      if (INCLUSIVE && l2_stat[0].snoops_on_m == snoops)
        tb_error($sformatf("round %0d: B's miss did not back-invalidate A's M copy", round));
    end
    if (l2_stat[1].err_grants != 4)
      tb_error($sformatf("%0d of 4 failed reads reached B with err", l2_stat[1].err_grants));
    print_stats();
    final_sweep();
  endtask

  // A filter victim whose LLC way is the one a fill is replacing
  task automatic t_model_filter_victim_replaced_way();
    longint lines[$];
    longint snoops;
    start_test();
    apb_write(REG_COS_MASK + 4, 32'hFFFC);
    l2_cfg[2].cos = 1;
    for (int round = 0; round < 8; round++) begin
      apb_write(REG_COS_MASK, round < 4 ? 32'h0001 : 32'h0003);
      set_lines($urandom_range(7), $urandom_range((1 << `HYL_SET_W) - 1), 15, lines);
      // Two-way rounds: W takes the second way first
      if (round >= 4) begin
        push(3, make_op(OP_LOAD, lines[13], AFTER_DROP));
        wait_idle();
      end
      push(0, make_op(OP_STORE, lines[0]));
      wait_idle();
      for (int k = 2; k < 13; k++) push(2, make_op(OP_LOAD, lines[k]));
      wait_idle();
      snoops = l2_stat[0].snoops_on_m;
      // Two-way rounds: a second miss takes X's LLC way just before B's
      if (round >= 4) push(3, make_op(OP_LOAD, lines[14], AFTER_DROP));
      push(1, make_op(OP_DELAY, 0, AFTER_KEEP, 1'b0, round % 4));
      push(1, make_op(OP_LOAD, lines[1]));
      wait_idle();
      push(2, make_op(OP_LOAD, lines[0], AFTER_DROP));
      wait_idle();
      if (!INCLUSIVE && l2_stat[0].snoops_on_m == snoops)
        tb_error($sformatf("round %0d: X was not the filter victim", round));
    end
    print_stats();
    final_sweep();
  endtask

  // Two I/O writes of one ID on one set, the first behind a core miss whose CompAck waits
  task automatic t_model_io_commit_order();
    longint lines[$];
    start_test();
    apb_write(REG_IO_MASK, 32'h0003);
    apb_write(REG_COS_MASK, 32'h0003);
    apb_write(REG_COS_MASK + 4, 32'h0003);
    for (int round = 0; round < 4; round++) begin
      set_lines($urandom_range(7), $urandom_range((1 << `HYL_SET_W) - 1), 3, lines);
      l2_cfg[0].hold_compacks = 1'b1;
      push(0, make_op(OP_LOAD, lines[0]));
      wait_grants(0, l2_stat[0].grants + 1, "A's read of X");
      u_io.write(0, addr_of(lines[0]), 1, 5);
      u_io.write(0, addr_of(lines[1 + round % 2]), 1, 5);
      wait_cycles(100 + 20 * round);
      l2_cfg[0].hold_compacks = 1'b0;
      wait_io("I/O writes behind a held CompAck");
      wait_idle();
      io_read_back(lines, 1);
    end
    u_io.print_stats();
    final_sweep();
  endtask

  // A partial write whose line read fails is cancelled and leaves the line as it was
  task automatic t_model_io_partial_read_error();
    longint lines[$];
    io_burst_t burst;
    start_test();
    private_lines(0, 8, lines);
    // An I/O read teaches the model X's memory contents without filling the LLC
    io_read_back(lines, 2);
    foreach (lines[k]) begin
      fail_next_read(lines[k]);
      burst = u_io.make_burst(1'b1, k, addr_of(lines[k], 4 * k), 0, 2);
      burst.expect_error = 1'b1;
      u_io.push(burst);
    end
    wait_io("partial writes with failed line reads");
    foreach (lines[k]) push(0, make_op(OP_LOAD, lines[k], AFTER_DROP));
    wait_idle();
    if (u_io.slverr_writes != lines.size())
      tb_error($sformatf("%0d of %0d cancelled writes answered SLVERR", u_io.slverr_writes,
                         lines.size()));
    u_io.print_stats();
    final_sweep();
  endtask

  // Misses that wait for a memory read slot get it in age order
  task automatic fill_read_slots(int slice, ref longint lines[$]);
    lines.delete();
    region++;
    for (int k = 0; k < `HYL_MAX_MEM_READS; k++) begin
      lines.push_back(make_line(slice, k * 17 % (1 << `HYL_SET_W), (longint'(region) << 14) | k));
      remember(lines[k]);
      push(k % 4, make_op(OP_LOAD, lines[k], AFTER_DROP));
    end
  endtask

  function automatic longint fresh_line(int slice, int set);
    longint line;
    region++;
    line = make_line(slice, set, longint'(region) << 14);
    remember(line);
    return line;
  endfunction

  task automatic t_model_memory_slot_age_order();
    longint busy[$];
    longint waiters[$];
    int slice;
    for (int c = 0; c < 4; c++) begin
      l2_cfg[c].ddat_depth      = 16;
      l2_cfg[c].max_outstanding = 8;
    end
    start_test();
    slice = $urandom_range(7);
    for (int round = 0; round < 8; round++) begin
      hold_memory_reads(1'b1);
      fill_read_slots(slice, busy);
      wait_cycles(200);
      waiters.delete();
      for (int c = 4; c < CORES; c++) waiters.push_back(fresh_line(slice, 600 + 4 * round + c));
      // E first, then F timed around the release of one read, then G and H
      push(4, make_op(OP_LOAD, waiters[0], AFTER_DROP));
      wait_cycles(30);
      push(5, make_op(OP_LOAD, waiters[1], AFTER_DROP));
      wait_cycles(round);
      release_one_read(slice);
      wait_cycles(40);
      push(6, make_op(OP_LOAD, waiters[2], AFTER_DROP));
      push(7, make_op(OP_DELAY, 0, AFTER_KEEP, 1'b0, 3));
      push(7, make_op(OP_LOAD, waiters[3], AFTER_DROP));
      for (int k = 0; k < 3; k++) begin
        wait_cycles(40);
        release_one_read(slice);
      end
      wait_cycles(60);
      hold_memory_reads(1'b0);
      wait_idle();
      for (int k = 1; k < waiters.size(); k++) begin
        if (read_position(waiters[k]) < read_position(waiters[k-1]))
          tb_error($sformatf("round %0d: memory read of waiter %0d issued before waiter %0d's",
                             round, k, k - 1));
      end
    end
    print_stats();
    final_sweep();
  endtask

  // A wake event in the cycles in which a pass decides to park
  task automatic t_model_wake_in_flight();
    longint busy[$];
    longint line;
    longint held;
    int slice;
    int set;
    for (int c = 0; c < 4; c++) begin
      l2_cfg[c].ddat_depth      = 16;
      l2_cfg[c].max_outstanding = 8;
    end
    start_test();
    slice = $urandom_range(7);

    // A memory read slot freed at a sweep of offsets from E's request
    for (int offset = 0; offset < 8; offset++) begin
      hold_memory_reads(1'b1);
      fill_read_slots(slice, busy);
      wait_cycles(200);
      line = fresh_line(slice, 700 + offset);
      push(4, make_op(OP_LOAD, line, AFTER_DROP));
      wait_cycles(offset);
      release_one_read(slice);
      wait_cycles(200);
      if (read_position(line) < 0)
        tb_error($sformatf("offset %0d: E's read was not issued into the freed slot", offset));
      hold_memory_reads(1'b0);
      wait_idle();
    end

    // The one allowed way freed by A's CompAck at a sweep of offsets
    apb_write(REG_COS_MASK, 32'h0001);
    set = $urandom_range((1 << `HYL_SET_W) - 1);
    for (int offset = 0; offset < 8; offset++) begin
      held = fresh_line(slice, set);
      line = fresh_line(slice, set);
      l2_cfg[0].hold_compacks = 1'b1;
      push(0, make_op(OP_LOAD, held, AFTER_DROP));
      wait_grants(0, l2_stat[0].grants + 1, "A's read");
      push(4, make_op(OP_LOAD, line, AFTER_DROP));
      wait_cycles(offset);
      l2_cfg[0].hold_compacks = 1'b0;
      wait_cycles(300);
      if (read_position(line) < 0)
        tb_error($sformatf("offset %0d: E was not woken by A's CompAck", offset));
      wait_idle();
    end

    // A class mask write at a sweep of offsets while the only way is held
    for (int offset = 0; offset < 8; offset++) begin
      apb_write(REG_COS_MASK, 32'h0001);
      held = fresh_line(slice, set);
      line = fresh_line(slice, set);
      l2_cfg[0].hold_compacks = 1'b1;
      push(0, make_op(OP_LOAD, held, AFTER_DROP));
      wait_grants(0, l2_stat[0].grants + 1, "A's read");
      push(4, make_op(OP_LOAD, line, AFTER_DROP));
      wait_cycles(offset);
      apb_write(REG_COS_MASK, 32'h0003);
      wait_cycles(300);
      if (read_position(line) < 0)
        tb_error($sformatf("offset %0d: E was not woken by the class mask write", offset));
      l2_cfg[0].hold_compacks = 1'b0;
      wait_idle();
    end
    print_stats();
    final_sweep();
  endtask

  `include "tb_tests_io.svh"
  `include "tb_tests_wb.svh"
  `include "tb_tests_maint.svh"
  `include "tb_tests_closure.svh"
  `include "tb_tests_mutant.svh"
  `include "tb_tests_stress.svh"
  `include "tb_tests_cover.svh"
  `include "tb_tests_ddat.svh"
  `include "tb_tests_queues.svh"
  `include "tb_tests_order.svh"
  `include "tb_tests_mut_commit.svh"
  `include "tb_tests_corner.svh"
  `include "tb_tests_gaps.svh"
  `include "tb_tests_timing.svh"
  `include "tb_tests_held.svh"
  `include "tb_tests_filter_paths.svh"
  `include "tb_tests_reach.svh"
  `include "tb_tests_window.svh"
  `include "tb_tests_maint_victim.svh"
  `include "tb_tests_strided.svh"
  `include "tb_tests_fixes.svh"
  `include "tb_tests_age.svh"
  `include "tb_tests_age_behind.svh"
  `include "tb_tests_noninc_miss.svh"
  `include "tb_tests_age_pair.svh"
  `include "tb_tests_age_snpq.svh"
  `include "tb_tests_age_io.svh"
  `include "tb_tests_age_filter.svh"
  `include "tb_tests_age_victim.svh"
  `include "tb_tests_age_backinv.svh"
  `include "tb_tests_age_second.svh"

  // Test selection

  initial begin
    cycle       = 0;
    tb_seed     = 1;
    tb_errors   = 0;
    ref_errors  = 0;
    ref_running = 1'b0;
    count_beats = 1'b0;
    ddat_beats  = 0;
    mem_reads   = 0;
    irq_seen    = 1'b0;
    irq_enable_shadow = '0;
    irq_enable_cycle  = 0;
    watch_slice = -1;
    watch_set   = -1;
    watch_reads = 0;
    region      = 0;
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite  = 1'b0;
    apb_paddr   = '0;
    apb_pwdata  = '0;
    max_cycles  = 2000000;
    traffic_cycles = 20000;
    test_name   = "t_smoke";
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", tb_seed));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("traffic_cycles=%d", traffic_cycles));
    void'($value$plusargs("error_limit=%d", error_limit));
    void'($value$plusargs("trace_line=%h", trace_line));
    trace_all = $test$plusargs("trace_all");
    void'($urandom(tb_seed));
    memory_plusargs();
    for (int c = 0; c < CORES; c++) begin
      default_l2_cfg(c);
      l2_ops[c].delete();
      l2_hot[c].delete();
      l2_stat[c] = '{default: 0};
      l2_idle[c] = 1'b0;
    end
    $display("test %s seed %0d build %s", test_name, tb_seed,
             INCLUSIVE ? "inclusive" : "non-inclusive");

    case (test_name)
      "t_smoke":            t_smoke();
      "t_hit_latency":      t_hit_latency();
      "t_uniform_hits":     t_uniform_hits();
      "t_stream_clean":     t_stream_clean();
      "t_stream_dirty":     t_stream_dirty();
      "t_stream_dirty_stride": t_stream_dirty_stride();
      "t_random_private":   t_random_private();
      "t_random_shared":    t_random_shared();
      "t_wb_cross_snoop":   t_wb_cross_snoop();
      "t_silent_forwarder": t_silent_forwarder();
      "t_victim_backinv":   t_victim_backinv();
      "t_one_way_mask":     t_one_way_mask();
      "t_mask_change_locked": t_mask_change_locked();
      "t_apb_regs":         t_apb_regs();
      "t_io_read":          t_io_read();
      "t_io_write_full":    t_io_write_full();
      "t_io_write_partial": t_io_write_partial();
      "t_io_order":         t_io_order();
      "t_io_mixed":         t_io_mixed();
      "t_random_io":        t_random_io();
      "t_io_reset_mid":     t_io_reset_mid();
      "t_io_snponce_owner": t_io_snponce_owner();
      "t_io_ways_deadlock": t_io_ways_deadlock();
      "t_io_partial_read_fail": t_io_partial_read_fail();
      "t_io_partial_owner_m": t_io_partial_owner_m();
      "t_io_bandwidth":     t_io_bandwidth();
      "t_io_write_hit_way": t_io_write_hit_way();
      "t_backinv_upgrade":  t_backinv_upgrade();
      "t_model_wb_buffer_dirty_flag":       t_model_wb_buffer_dirty_flag();
      "t_model_snponce_owner_presence":     t_model_snponce_owner_presence();
      "t_model_snponce_writeback_buffer":   t_model_snponce_writeback_buffer();
      "t_model_victim_fill_read_error":     t_model_victim_fill_read_error();
      "t_model_filter_victim_replaced_way": t_model_filter_victim_replaced_way();
      "t_model_io_commit_order":            t_model_io_commit_order();
      "t_model_io_partial_read_error":      t_model_io_partial_read_error();
      "t_model_memory_slot_age_order":      t_model_memory_slot_age_order();
      "t_model_wake_in_flight":             t_model_wake_in_flight();
      "t_mem_read_err":     t_mem_read_err();
      "t_mem_write_err":    t_mem_write_err();
      "t_ecc_single":       t_ecc_single();
      "t_ecc_double":       t_ecc_double();
      "t_reset_mid":        t_reset_mid();
      "t_random_init":      t_random_init();
      "t_stale_own_bit":    t_stale_own_bit();
      "t_compack_class":    t_compack_class();
      "t_wb_buffer_release": t_wb_buffer_release();
      "t_maint_clean_set_way": t_maint_clean_set_way();
      "t_maint_flush_set_way": t_maint_flush_set_way();
      "t_maint_clean_range":   t_maint_clean_range();
      "t_maint_flush_range":   t_maint_flush_range();
      "t_maint_traffic":       t_maint_traffic();
      "t_maint_traffic_io":    t_maint_traffic_io();
      "t_maint_one_line":      t_maint_one_line();
      "t_maint_flush_all":     t_maint_flush_all();
      "t_maint_reset":         t_maint_reset();
      "t_maint_write_err":     t_maint_write_err();
      "t_maint_mask_change":   t_maint_mask_change();
      "t_maint_apb":           t_maint_apb();
      "t_backinv_fill_way":    t_backinv_fill_way();
      "t_maint_range_addr":    t_maint_range_addr();
      "t_maint_range_threshold": t_maint_range_threshold();
      "t_maint_range_refuse":  t_maint_range_refuse();
      "t_maint_flush_saturated": t_maint_flush_saturated();
      "t_maint_uniform_hits":  t_maint_uniform_hits();
      "t_readshared_lost_dirty": t_readshared_lost_dirty();
      "t_io_cancel_victim":    t_io_cancel_victim();
      "t_slice_full":          t_slice_full();
      "t_slice_full_maint":    t_slice_full_maint();
      "t_cover_noninc":        t_cover_noninc();
      "t_ddat_hotspot":        t_ddat_hotspot();
      "t_ddat_fanout":         t_ddat_fanout();
      "t_ddat_mixed":          t_ddat_mixed();
      "t_ddat_latency":        t_ddat_latency();
      "t_set_storm":           t_set_storm();
      "t_same_set_arrivals":   t_same_set_arrivals();
      "t_queue_exhaust":       t_queue_exhaust();
      "t_order_set_ways":      t_order_set_ways();
      "t_order_writeback_fill": t_order_writeback_fill();
      "t_order_wb_entries":    t_order_wb_entries();
      "t_order_snoop_queue":   t_order_snoop_queue();
      "t_order_set_wb_leave":  t_order_set_wb_leave();
      "t_order_noninc_wb_fill": t_order_noninc_wb_fill();
      "t_order_snpq_set_leave": t_order_snpq_set_leave();
      "t_order_snpq_set_class": t_order_snpq_set_class();
      "t_order_set_rejoin":    t_order_set_rejoin();
      "t_order_set_rejoin_young": t_order_set_rejoin_young();
      "t_order_behind_head":   t_order_behind_head();
      "t_lone_upgrade":        t_lone_upgrade();
      "t_corner_maint_wait":   t_corner_maint_wait();
      "t_corner_upgrade_wait": t_corner_upgrade_wait();
      "t_corner_filter_wait":  t_corner_filter_wait();
      "t_crossed_evictions":   t_crossed_evictions();
      "t_io_ecc_uncorr":       t_io_ecc_uncorr();
      "t_maint_ecc_uncorr":    t_maint_ecc_uncorr();
      "t_maint_events":        t_maint_events();
      "t_one_tag_bank":        t_one_tag_bank();
      "t_mask_lock_align":     t_mask_lock_align();
      "t_retire_reuse":        t_retire_reuse();
      "t_maint_flush_ackstorm": t_maint_flush_ackstorm();
      "t_held_writes":         t_held_writes();
      "t_filter_io_read_dropped": t_filter_io_read_dropped();
      "t_reach_held_way":      t_reach_held_way();
      "t_readshared_way_writeback": t_readshared_way_writeback();
      "t_maint_victim_lock":   t_maint_victim_lock();
      "t_reset_regs":          t_reset_regs();
      "t_order_wb_rejoin_age": t_order_wb_rejoin_age();
      "t_order_front_age":     t_order_front_age();
      "t_order_front_pair":    t_order_front_pair();
      "t_order_snpq_head_miss": t_order_snpq_head_miss();
      "t_order_io_write_set":  t_order_io_write_set();
      "t_order_filter_front":  t_order_filter_front();
      "t_order_wb_victim_way": t_order_wb_victim_way();
      "t_order_wb_backinv":    t_order_wb_backinv();
      "t_order_wb_second_front": t_order_wb_second_front();
      "t_noninc_owner_snoop_first": t_noninc_owner_snoop_first();
      "t_read_events_once":    t_read_events_once();
      default:              $fatal(1, "unknown test %s", test_name);
    endcase
    finish_test();
  end

endmodule
