// Top-level testbench of the Hauyne LLC

`timescale 1ns / 1ps
`include "hyl_defs.vh"

`ifndef HYL_TB_INCLUSIVE
`define HYL_TB_INCLUSIVE 1
`endif

module tb_top #(
    parameter int INCLUSIVE = `HYL_TB_INCLUSIVE
);

  import hyl_tb_pkg::*;
  import hyl_ref_dpi::*;

  localparam int CORES = `HYL_NUM_CORES;
  localparam int PORTS = `HYL_NUM_MEM_PORTS;
  localparam int WAYS = `HYL_WAYS;
  localparam int INIT_CYCLES = 256;
  localparam int HIT_LATENCY_TARGET = 18;
  localparam real UNIFORM_HIT_TARGET = 80.0;
  localparam real STREAM_TARGET = 85.0;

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

  // I/O port, held idle
  wire                        io_awready;
  wire                        io_wready;
  wire                        io_bvalid;
  wire [   `HYL_IO_ID_W-1:0]  io_bid;
  wire [                1:0]  io_bresp;
  wire                        io_arready;
  wire                        io_rvalid;
  wire [   `HYL_IO_ID_W-1:0]  io_rid;
  wire [ `HYL_IO_DATA_W-1:0]  io_rdata;
  wire [                1:0]  io_rresp;
  wire                        io_rlast;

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
      .INCLUSIVE(INCLUSIVE)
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
      .s_io_awvalid      (1'b0),
      .s_io_awready      (io_awready),
      .s_io_awid         ('0),
      .s_io_awaddr       ('0),
      .s_io_awlen        (8'd0),
      .s_io_awsize       (3'd0),
      .s_io_awburst      (2'd0),
      .s_io_awlock       (1'b0),
      .s_io_awcache      (4'd0),
      .s_io_awprot       (3'd0),
      .s_io_wvalid       (1'b0),
      .s_io_wready       (io_wready),
      .s_io_wdata        ('0),
      .s_io_wstrb        ('0),
      .s_io_wlast        (1'b0),
      .s_io_bvalid       (io_bvalid),
      .s_io_bready       (1'b1),
      .s_io_bid          (io_bid),
      .s_io_bresp        (io_bresp),
      .s_io_arvalid      (1'b0),
      .s_io_arready      (io_arready),
      .s_io_arid         ('0),
      .s_io_araddr       ('0),
      .s_io_arlen        (8'd0),
      .s_io_arsize       (3'd0),
      .s_io_arburst      (2'd0),
      .s_io_arlock       (1'b0),
      .s_io_arcache      (4'd0),
      .s_io_arprot       (3'd0),
      .s_io_rvalid       (io_rvalid),
      .s_io_rready       (1'b1),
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
  int     region;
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
    if (cycle > max_cycles) $fatal(1, "cycle limit of %0d reached", max_cycles);
  end

  // The I/O master is idle, so the port never answers
  a_io_quiet :
  assert property (@(posedge clk) disable iff (rst) !io_bvalid && !io_rvalid)
  else tb_error("I/O port answered a transfer that was never sent");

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
    rdata  = apb_prdata;
    slverr = apb_pslverr;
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
    return g_mem[0].u_mem.idle() && g_mem[1].u_mem.idle();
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
    wait_idle();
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
        "wb_buffer_hits": total += l2_stat[c].wb_buffer_hits;
        "requests":       total += l2_stat[c].requests;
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
  task automatic hit_bandwidth(after_e after, output real percent);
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
    ddat_beats  = 0;
    count_beats = 1'b1;
    wait_cycles(window);
    count_beats = 1'b0;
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

  task automatic t_one_way_mask();
    $fatal(1, "t_one_way_mask needs the class-mask registers, which are not documented yet");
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

  task automatic t_mem_write_err();
    longint lines[$];
    int rate;
    rate = 50;
    void'($value$plusargs("error_pct=%d", rate));
    start_test();
    set_errors(0, rate);
    for (int round = 0; round < 4; round++) begin
      set_lines(round % 8, 7 + round, 40, lines);
      foreach (lines[k]) push(k % CORES, make_op(OP_STORE, lines[k], AFTER_EVICT));
      wait_idle();
    end
    set_errors(0, 0);
    print_stats();
    if (g_mem[0].u_mem.write_errors + g_mem[1].u_mem.write_errors == 0)
      tb_error("no memory write error was injected");
    if (!irq_seen) tb_error("memory write errors did not raise the interrupt");
    final_sweep();
  endtask

  task automatic ecc_test(bit double_error);
    longint lines[$];
    int bit_index;
    start_test();
    private_lines(0, 16, lines);
    foreach (lines[k]) push(0, make_op(OP_LOAD, lines[k], AFTER_EVICT));
    wait_idle();
    foreach (lines[k]) begin
      if (double_error) begin
        bit_index = $urandom_range(3) * 64 + $urandom_range(62);
        flip_all_ways(lines[k], k % 2, bit_index);
        flip_all_ways(lines[k], k % 2, bit_index + 1);
      end else begin
        flip_all_ways(lines[k], 0, $urandom_range(287));
        flip_all_ways(lines[k], 1, $urandom_range(287));
      end
    end
    foreach (lines[k]) push(1, make_op(OP_LOAD, lines[k], AFTER_DROP));
    wait_idle();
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
      "t_random_private":   t_random_private();
      "t_random_shared":    t_random_shared();
      "t_wb_cross_snoop":   t_wb_cross_snoop();
      "t_silent_forwarder": t_silent_forwarder();
      "t_victim_backinv":   t_victim_backinv();
      "t_one_way_mask":     t_one_way_mask();
      "t_mem_read_err":     t_mem_read_err();
      "t_mem_write_err":    t_mem_write_err();
      "t_ecc_single":       t_ecc_single();
      "t_ecc_double":       t_ecc_double();
      "t_reset_mid":        t_reset_mid();
      "t_random_init":      t_random_init();
      "t_stale_own_bit":    t_stale_own_bit();
      "t_compack_class":    t_compack_class();
      default:              $fatal(1, "unknown test %s", test_name);
    endcase
    finish_test();
  end

endmodule
