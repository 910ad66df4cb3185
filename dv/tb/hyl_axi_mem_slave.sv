// AXI4 memory model for one memory port of the block

`timescale 1ns / 1ps
`include "hyl_defs.vh"

module hyl_axi_mem_slave #(
    parameter int PORT = 0
) (
    input wire clk,
    input wire rst,

    input  wire                         s_awvalid,
    output logic                        s_awready,
    input  wire  [  `HYL_MEM_ID_W-1:0]  s_awid,
    input  wire  [      `HYL_PA_W-1:0]  s_awaddr,
    input  wire  [                7:0]  s_awlen,
    input  wire  [                2:0]  s_awsize,
    input  wire  [                1:0]  s_awburst,
    input  wire  [                3:0]  s_awcache,
    input  wire  [                2:0]  s_awprot,
    input  wire                         s_wvalid,
    output logic                        s_wready,
    input  wire  [`HYL_MEM_DATA_W-1:0]  s_wdata,
    input  wire  [               63:0]  s_wstrb,
    input  wire                         s_wlast,
    output logic                        s_bvalid,
    input  wire                         s_bready,
    output logic [  `HYL_MEM_ID_W-1:0]  s_bid,
    output logic [                1:0]  s_bresp,
    input  wire                         s_arvalid,
    output logic                        s_arready,
    input  wire  [  `HYL_MEM_ID_W-1:0]  s_arid,
    input  wire  [      `HYL_PA_W-1:0]  s_araddr,
    input  wire  [                7:0]  s_arlen,
    input  wire  [                2:0]  s_arsize,
    input  wire  [                1:0]  s_arburst,
    input  wire  [                3:0]  s_arcache,
    input  wire  [                2:0]  s_arprot,
    output logic                        s_rvalid,
    input  wire                         s_rready,
    output logic [  `HYL_MEM_ID_W-1:0]  s_rid,
    output logic [`HYL_MEM_DATA_W-1:0]  s_rdata,
    output logic [                1:0]  s_rresp,
    output logic                        s_rlast
);

  localparam bit [1:0] RESP_OKAY = 2'b00;
  localparam bit [1:0] RESP_SLVERR = 2'b10;
  localparam bit [1:0] RESP_DECERR = 2'b11;
  localparam int WRITE_SLOTS = `HYL_PEND_WRITES;

  // Settings; the testbench applies its plusargs at time zero
  int     fixed_latency = 0;
  int     latency_min = 10;
  int     latency_max = 80;
  int     ready_pct = 70;
  int     read_error_pct = 0;
  int     write_error_pct = 0;

  // Directed controls. Read responses wait while hold_reads is set, except
  // for release_reads of them, and a line in fail_next_read gets SLVERR once.
  // A line in slow_next_read gets that latency on its next read, and AWREADY
  // stays low while hold_awready is set.
  bit     hold_reads = 1'b0;
  int     release_reads = 0;
  bit     fail_next_read [longint];
  int     slow_next_read [longint];
  bit     hold_awready = 1'b0;
  longint read_order     [$];
  longint write_order    [$];

  typedef struct {
    bit [`HYL_MEM_ID_W-1:0] id;
    longint                 line;
    longint                 due;
    bit [1:0]               resp;
  } pending_t;

  bit [`HYL_MEM_DATA_W-1:0] memory      [longint];
  pending_t                 reads       [$];
  pending_t                 writes      [$];
  pending_t                 aw_queue    [$];
  bit [`HYL_MEM_DATA_W-1:0] w_queue     [$];
  int                       write_open  [longint];
  int                       reads_open  [`HYL_SLICES_PER_PORT];
  longint                   now;
  pending_t                 r_current;
  pending_t                 b_current;
  bit                       seeded = 1'b0;

  // Statistics for the tests
  longint                   read_count;
  longint                   write_count;
  longint                   read_errors;
  longint                   write_errors;

  // Contents of a line never written: a fixed function of its address
  function automatic bit [`HYL_MEM_DATA_W-1:0] initial_line(longint line);
    bit [`HYL_MEM_DATA_W-1:0] value;
    for (int w = 0; w < 8; w++) value[w*64+:64] = {line[41:0], 19'h0ACE1, w[2:0]};
    return value;
  endfunction

  function automatic bit [`HYL_MEM_DATA_W-1:0] read_line(longint line);
    if (memory.exists(line)) return memory[line];
    return initial_line(line);
  endfunction

  // Backdoor read for the tests: the line as memory holds it, with every
  // write whose data has arrived applied, whether or not its response has left
  function automatic bit [`HYL_MEM_DATA_W-1:0] backdoor_read(longint line);
    return read_line(line);
  endfunction

  function automatic longint latency();
    if (fixed_latency > 0) return longint'(fixed_latency);
    return longint'($urandom_range(latency_max, latency_min));
  endfunction

  function automatic bit ready_now();
    if (fixed_latency > 0) return 1'b1;
    return $urandom_range(99) < ready_pct;
  endfunction

  function automatic void fail(string message);
    hyl_tb_pkg::tb_error($sformatf("memory port %0d: %s", PORT, message));
  endfunction

  // Oldest-per-ID entry that is due; random among them unless the latency is fixed
  function automatic int pick(ref pending_t queue[$]);
    int choices[$];
    bit seen_id[bit [`HYL_MEM_ID_W-1:0]];
    foreach (queue[k]) begin
      if (!seen_id.exists(queue[k].id)) begin
        seen_id[queue[k].id] = 1'b1;
        if (queue[k].due <= now) choices.push_back(k);
      end
    end
    if (choices.size() == 0) return -1;
    if (fixed_latency > 0) return choices[0];
    return choices[$urandom_range(choices.size() - 1)];
  endfunction

  function automatic void check_address(string channel, bit [`HYL_MEM_ID_W-1:0] id,
                                        bit [`HYL_PA_W-1:0] addr);
    int slice;
    slice = hyl_tb_pkg::slice_of(longint'(addr[`HYL_PA_W-1:6]));
    if (addr[5:0] != 0) fail($sformatf("%s address %0h is not line aligned", channel, addr));
    if (slice / `HYL_SLICES_PER_PORT != PORT)
      fail($sformatf("%s of line %0h (slice %0d) on the wrong port", channel, addr >> 6, slice));
    if (int'(id[`HYL_MEM_ID_W-1:`HYL_ENTRY_W]) != slice % `HYL_SLICES_PER_PORT)
      fail($sformatf("%s ID %0h does not name slice %0d", channel, id, slice));
  endfunction

  function automatic void reset_model();
    reads.delete();
    writes.delete();
    aw_queue.delete();
    w_queue.delete();
    write_open.delete();
    foreach (reads_open[s]) reads_open[s] = 0;
    r_current.due = -1;
    b_current.due = -1;
  endfunction

  always @(posedge clk) begin
    if (!seeded) begin
      void'($urandom(hyl_tb_pkg::tb_seed * 977 + PORT * 31 + 5));
      seeded = 1'b1;
    end
    now = hyl_tb_pkg::cycle;

    // A reset ends every transaction in flight
    if (rst) begin
      reset_model();
      s_awready <= 1'b0;
      s_wready  <= 1'b0;
      s_arready <= 1'b0;
      s_bvalid  <= 1'b0;
      s_rvalid  <= 1'b0;
      s_bid     <= '0;
      s_bresp   <= '0;
      s_rid     <= '0;
      s_rdata   <= '0;
      s_rresp   <= '0;
      s_rlast   <= 1'b0;
    end else begin
      // Read addresses
      if (s_arvalid && s_arready) begin
        pending_t read;
        int slice;
        check_address("read", s_arid, s_araddr);
        read.id   = s_arid;
        read.line = longint'(s_araddr[`HYL_PA_W-1:6]);
        read.due  = now + latency() - 1;
        read.resp = RESP_OKAY;
        if ($urandom_range(99) < read_error_pct) begin
          read.resp = $urandom_range(1) ? RESP_SLVERR : RESP_DECERR;
          read_errors++;
        end
        if (fail_next_read.exists(read.line)) begin
          fail_next_read.delete(read.line);
          read.resp = RESP_SLVERR;
          read_errors++;
        end
        if (slow_next_read.exists(read.line)) begin
          read.due = now + slow_next_read[read.line] - 1;
          slow_next_read.delete(read.line);
        end
        read_order.push_back(read.line);
        if (write_open.exists(read.line))
          fail($sformatf("read of line %0h while its write is outstanding", read.line));
        foreach (reads[k]) begin
          if (reads[k].id == s_arid) fail($sformatf("read ID %0h reused while outstanding", s_arid));
        end
        if (r_current.due >= 0 && r_current.id == s_arid)
          fail($sformatf("read ID %0h reused while outstanding", s_arid));
        slice = int'(s_arid[`HYL_MEM_ID_W-1:`HYL_ENTRY_W]);
        reads_open[slice]++;
        if (reads_open[slice] > `HYL_MAX_MEM_READS)
          fail($sformatf("slice %0d has %0d reads outstanding", PORT * 4 + slice,
                         reads_open[slice]));
        reads.push_back(read);
        read_count++;
        if (read.line == hyl_tb_pkg::trace_line || hyl_tb_pkg::trace_all)
          $display("cycle %0d memory %0d line %0h: read ID %0h", now, PORT, read.line, s_arid);
      end

      // Write addresses and data, paired in order
      if (s_awvalid && s_awready) begin
        pending_t write;
        check_address("write", s_awid, s_awaddr);
        if (s_awid[`HYL_ENTRY_W-1:0] >= WRITE_SLOTS)
          fail($sformatf("write ID %0h names pending-write index past %0d", s_awid,
                         WRITE_SLOTS - 1));
        write.id   = s_awid;
        write.line = longint'(s_awaddr[`HYL_PA_W-1:6]);
        if (write_open.exists(write.line))
          fail($sformatf("second write of line %0h before the first one's response", write.line));
        write_open[write.line] = 1;
        aw_queue.push_back(write);
      end
      if (s_wvalid && s_wready) w_queue.push_back(s_wdata);
      while (aw_queue.size() > 0 && w_queue.size() > 0) begin
        pending_t write;
        write = aw_queue.pop_front();
        // An injected write error still stores the data, so later reads stay checkable
        memory[write.line] = w_queue.pop_front();
        write_order.push_back(write.line);
        write.due = now + latency() - 1;
        write.resp = RESP_OKAY;
        if ($urandom_range(99) < write_error_pct) begin
          write.resp = RESP_SLVERR;
          write_errors++;
        end
        writes.push_back(write);
        write_count++;
        if (write.line == hyl_tb_pkg::trace_line || hyl_tb_pkg::trace_all)
          $display("cycle %0d memory %0d line %0h: write ID %0h data %0h", now, PORT, write.line,
                   write.id, memory[write.line]);
      end

      // Read data
      if (s_rvalid && s_rready) begin
        reads_open[int'(r_current.id[`HYL_MEM_ID_W-1:`HYL_ENTRY_W])]--;
        r_current.due = -1;
        s_rvalid <= 1'b0;
      end
      if (r_current.due < 0 && (!hold_reads || release_reads > 0)) begin
        int k;
        k = pick(reads);
        if (k >= 0) begin
          if (hold_reads) release_reads--;
          r_current = reads[k];
          reads.delete(k);
          s_rvalid <= 1'b1;
          s_rid    <= r_current.id;
          s_rresp  <= r_current.resp;
          s_rlast  <= 1'b1;
          s_rdata  <= (r_current.resp == RESP_OKAY) ? read_line(r_current.line) :
              {16{$urandom()}};
        end
      end

      // Write responses
      if (s_bvalid && s_bready) begin
        write_open.delete(b_current.line);
        b_current.due = -1;
        s_bvalid <= 1'b0;
      end
      if (b_current.due < 0) begin
        int k;
        k = pick(writes);
        if (k >= 0) begin
          b_current = writes[k];
          writes.delete(k);
          s_bvalid <= 1'b1;
          s_bid    <= b_current.id;
          s_bresp  <= b_current.resp;
        end
      end

      s_arready <= ready_now();
      s_awready <= ready_now() && !hold_awready;
      s_wready  <= ready_now();
    end
  end

  function automatic bit idle();
    return reads.size() == 0 && writes.size() == 0 && aw_queue.size() == 0 &&
        w_queue.size() == 0 && r_current.due < 0 && b_current.due < 0;
  endfunction

  // Master side of the AXI4 handshakes

  a_ar_stable :
  assert property (@(posedge clk) disable iff (rst) s_arvalid && !s_arready |=> s_arvalid &&
                   $stable({s_arid, s_araddr, s_arlen, s_arsize, s_arburst, s_arcache, s_arprot}))
  else fail("AR changed before ARREADY");

  a_aw_stable :
  assert property (@(posedge clk) disable iff (rst) s_awvalid && !s_awready |=> s_awvalid &&
                   $stable({s_awid, s_awaddr, s_awlen, s_awsize, s_awburst, s_awcache, s_awprot}))
  else fail("AW changed before AWREADY");

  a_w_stable :
  assert property (@(posedge clk) disable iff (rst) s_wvalid && !s_wready |=> s_wvalid &&
                   $stable({s_wdata, s_wstrb, s_wlast}))
  else fail("W changed before WREADY");

  a_ar_shape :
  assert property (@(posedge clk) disable iff (rst) s_arvalid |-> s_arlen == 8'd0 &&
                   s_arsize == 3'd6 && s_arburst == 2'b01 && s_arcache == 4'b0011 &&
                   s_arprot == 3'b000)
  else fail("AR is not one 64-byte INCR beat");

  a_aw_shape :
  assert property (@(posedge clk) disable iff (rst) s_awvalid |-> s_awlen == 8'd0 &&
                   s_awsize == 3'd6 && s_awburst == 2'b01 && s_awcache == 4'b0011 &&
                   s_awprot == 3'b000)
  else fail("AW is not one 64-byte INCR beat");

  a_w_shape :
  assert property (@(posedge clk) disable iff (rst) s_wvalid |-> s_wlast && (&s_wstrb))
  else fail("W without WLAST or with a partial strobe");

endmodule
