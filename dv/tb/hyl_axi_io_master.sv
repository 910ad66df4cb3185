// AXI4 master on the coherent I/O port

`timescale 1ns / 1ps
`include "hyl_defs.vh"

module hyl_axi_io_master (
    input wire clk,
    input wire rst,

    output logic                        m_awvalid,
    input  wire                         m_awready,
    output logic [   `HYL_IO_ID_W-1:0]  m_awid,
    output logic [      `HYL_PA_W-1:0]  m_awaddr,
    output logic [                7:0]  m_awlen,
    output logic [                2:0]  m_awsize,
    output logic [                1:0]  m_awburst,
    output logic                        m_awlock,
    output logic [                3:0]  m_awcache,
    output logic [                2:0]  m_awprot,
    output logic                        m_wvalid,
    input  wire                         m_wready,
    output logic [ `HYL_IO_DATA_W-1:0]  m_wdata,
    output logic [`HYL_IO_DATA_W/8-1:0] m_wstrb,
    output logic                        m_wlast,
    input  wire                         m_bvalid,
    output logic                        m_bready,
    input  wire  [   `HYL_IO_ID_W-1:0]  m_bid,
    input  wire  [                1:0]  m_bresp,
    output logic                        m_arvalid,
    input  wire                         m_arready,
    output logic [   `HYL_IO_ID_W-1:0]  m_arid,
    output logic [      `HYL_PA_W-1:0]  m_araddr,
    output logic [                7:0]  m_arlen,
    output logic [                2:0]  m_arsize,
    output logic [                1:0]  m_arburst,
    output logic                        m_arlock,
    output logic [                3:0]  m_arcache,
    output logic [                2:0]  m_arprot,
    input  wire                         m_rvalid,
    output logic                        m_rready,
    input  wire  [   `HYL_IO_ID_W-1:0]  m_rid,
    input  wire  [ `HYL_IO_DATA_W-1:0]  m_rdata,
    input  wire  [                1:0]  m_rresp,
    input  wire                         m_rlast
);

  import hyl_tb_pkg::*;
  import hyl_ref_dpi::*;

  localparam int BUS_BYTES = `HYL_IO_DATA_W / 8;
  localparam bit [1:0] RESP_OKAY = 2'b00;
  localparam bit [1:0] RESP_EXOKAY = 2'b01;
  localparam bit [1:0] RESP_SLVERR = 2'b10;

  // Settings, which tests change through the instance
  bit     random_on = 1'b0;
  int     issue_pct = 20;
  int     write_pct = 50;
  int     id_count = 4;
  int     id_base = 0;
  int     max_writes = 24;
  int     max_reads = 24;
  int     bready_pct = 100;
  int     rready_pct = 100;
  int     refused_pct = 0;
  int     lock_pct = 5;
  int     wrap_pct = 30;
  int     narrow_pct = 40;
  int     unaligned_pct = 10;
  int     partial_pct = 40;
  int     zero_strobe_pct = 2;
  int     full_line_pct = 0;
  int     max_len = 15;
  bit     errors_allowed = 1'b0;
  bit     keep_in_reset = 1'b0;
  longint max_age = 0;
  longint hot[$];

  // Beats of one burst and the line operations they form
  typedef struct {
    longint     line;
    bit [511:0] bytes;
    longint     strobe;
    int         first_beat;
    int         last_beat;
  } line_op_t;

  typedef struct {
    io_burst_t burst;
    bit        refused;
    bit        data_sent;
    longint    created;
    longint    lines[$];
  } open_t;

  typedef struct {
    io_burst_t  burst;
    bit         refused;
    int         beat;
    int         op;
    bit [511:0] seen;
    longint     lanes;
    bit         failed;
    longint     created;
    line_op_t   ops[$];
  } read_t;

  io_burst_t  aw_queue     [$];
  io_burst_t  w_queue      [$];
  io_burst_t  ar_queue     [$];
  open_t      writes_open  [$];
  read_t      reads_open   [$];
  int         w_beat;
  int         writers      [longint];
  int         writer_id    [longint];
  bit         touched      [longint];
  bit         seeded = 1'b0;
  longint     serial;
  bit         aw_busy;
  bit         ar_busy;
  bit         w_busy;

  // Statistics for the tests
  longint     write_bursts;
  longint     read_bursts;
  longint     refused_bursts;
  longint     locked_bursts;
  longint     wrap_bursts;
  longint     narrow_bursts;
  longint     line_writes;
  longint     full_line_writes;
  longint     line_reads;
  longint     slverr_reads;
  longint     slverr_writes;
  longint     cancelled_writes;
  longint     b_count;
  longint     r_beats;
  longint     longest_write;
  longint     longest_read;

  function automatic void fail(string message);
    tb_error($sformatf("I/O master: %s", message));
  endfunction

  function automatic bit io_tracing(longint line);
    return trace_all || line == trace_line;
  endfunction

  // Messages are formatted only once io_tracing() says the line is traced
  function automatic void io_trace(longint line, string what);
    if (io_tracing(line))
      $display("cycle %0d I/O line %0h: %s", cycle, line, what);
  endfunction

  // Address rules

  function automatic bit is_refused(io_burst_t b);
    if (b.burst == 0 || b.burst == 3 || b.size > 5) return 1'b1;
    if (b.burst == 2) begin
      if (!(b.len inside {1, 3, 7, 15})) return 1'b1;
      if ((b.addr & ((longint'(1) << b.size) - 1)) != 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Beat address by the AXI rules, with an INCR burst kept inside its 4 KiB page
  function automatic longint beat_address(io_burst_t b, int index);
    longint bytes;
    longint aligned;
    longint total;
    longint base;
    bytes   = longint'(1) << b.size;
    aligned = b.addr & ~(bytes - 1);
    if (b.burst == 2) begin
      total = bytes * (b.len + 1);
      base  = b.addr & ~(total - 1);
      return base + ((b.addr - base + longint'(index) * bytes) % total);
    end
    if (index == 0) return b.addr;
    return (b.addr & ~longint'(4095)) | ((aligned + longint'(index) * bytes) & 4095);
  endfunction

  // Byte lanes of one beat on the 32-byte bus
  function automatic bit [BUS_BYTES-1:0] beat_lanes(io_burst_t b, int index);
    longint address;
    longint bytes;
    int     low;
    int     high;
    bit [BUS_BYTES-1:0] lanes;
    address = beat_address(b, index);
    bytes   = longint'(1) << b.size;
    low     = int'(address % BUS_BYTES);
    high    = int'(((address & ~(bytes - 1)) + bytes - 1) % BUS_BYTES);
    lanes   = '0;
    for (int k = low; k <= high; k++) lanes[k] = 1'b1;
    return lanes;
  endfunction

  // A write also starts a new operation where a WRAP burst returns to the
  // half of the line in which the current operation began
  function automatic void line_ops(io_burst_t b, ref line_op_t ops[$]);
    line_op_t op;
    longint   address;
    longint   previous;
    int       start_half;
    int       half;
    bit [BUS_BYTES-1:0] lanes;
    ops.delete();
    previous = -1;
    start_half = 0;
    for (int i = 0; i <= b.len; i++) begin
      address = beat_address(b, i);
      half = int'(address[5]);
      if (i == 0 || (address >> 6) != (previous >> 6) ||
          (b.write && b.burst == 2 && half != int'(previous[5]) && half == start_half)) begin
        if (i > 0) ops.push_back(op);
        op.line       = address >> 6;
        op.bytes      = '0;
        op.strobe     = 0;
        op.first_beat = i;
        start_half    = half;
      end
      op.last_beat = i;
      if (b.write) begin
        lanes = beat_lanes(b, i) & b.strb[i];
        for (int k = 0; k < BUS_BYTES; k++) begin
          if (lanes[k]) begin
            op.bytes[(half*BUS_BYTES+k)*8+:8] = b.data[i][k*8+:8];
            op.strobe[half*BUS_BYTES+k] = 1'b1;
          end
        end
      end
      previous = address;
    end
    ops.push_back(op);
  endfunction

  function automatic bit lines_free_for(longint lines[$], int id);
    foreach (lines[k]) begin
      if (writers.exists(lines[k]) && writers[lines[k]] > 0 && writer_id[lines[k]] != id)
        return 1'b0;
    end
    return 1'b1;
  endfunction

  // Bursts

  // A write's line operations reach the model as soon as the burst is
  // queued. Writes of one line that are open together share an ID, so the
  // model applies them in this order at their commits.
  function automatic void push(io_burst_t b);
    line_op_t ops[$];
    open_t    entry;
    read_t    read;
    bit       refused;
    if (b.len < 0 || b.len > 255 || b.size < 0 || b.size > 7 || b.id < 0 ||
        b.id >= (1 << `HYL_IO_ID_W))
      $fatal(1, "I/O burst with fields out of range");
    if (b.write && (b.data.size() != b.len + 1 || b.strb.size() != b.len + 1))
      $fatal(1, "I/O write burst needs %0d data and strobe beats", b.len + 1);
    b.serial = serial++;
    refused = is_refused(b);
    if (!refused) line_ops(b, ops);
    if (b.burst == 2) wrap_bursts++;
    if (b.size < 5) narrow_bursts++;
    if (b.lock) locked_bursts++;
    if (refused) refused_bursts++;

    if (b.write) begin
      entry.burst     = b;
      entry.refused   = refused;
      entry.data_sent = 1'b0;
      entry.created   = cycle;
      foreach (ops[k]) entry.lines.push_back(ops[k].line);
      if (!lines_free_for(entry.lines, b.id))
        $fatal(1, "I/O write with ID %0h meets an open write of another ID on one line", b.id);
      foreach (ops[k]) begin
        if (!writers.exists(ops[k].line)) writers[ops[k].line] = 0;
        writers[ops[k].line]++;
        writer_id[ops[k].line] = b.id;
        touched[ops[k].line] = 1'b1;
        line_writes++;
        if (ops[k].strobe == -1) full_line_writes++;
        if (io_tracing(ops[k].line))
          io_trace(ops[k].line, $sformatf("write ID %0h strobe %016h", b.id, ops[k].strobe));
        ref_check(hyl_ref_io_write(ops[k].line, ops[k].bytes, ops[k].strobe, b.serial, cycle));
      end
      writes_open.push_back(entry);
      aw_queue.push_back(b);
      w_queue.push_back(b);
      write_bursts++;
    end else begin
      foreach (ops[k]) touched[ops[k].line] = 1'b1;
      ar_queue.push_back(b);
      read_bursts++;
    end
  endfunction

  function automatic io_burst_t make_burst(bit write, int id, longint addr, int len, int size,
                                           int burst = 1, bit lock = 1'b0);
    io_burst_t b;
    b.write = write;
    b.id    = id;
    b.addr  = addr;
    b.len   = len;
    b.size  = size;
    b.burst = burst;
    b.lock  = lock;
    b.expect_error = 1'b0;
    b.data  = new[write ? len + 1 : 0];
    b.strb  = new[write ? len + 1 : 0];
    for (int i = 0; i < b.data.size(); i++) begin
      b.data[i] = {$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(),
                   $urandom(), $urandom()};
      b.strb[i] = '1;
    end
    return b;
  endfunction

  function automatic void write(int id, longint addr, int len, int size, int burst = 1,
                                bit lock = 1'b0);
    push(make_burst(1'b1, id, addr, len, size, burst, lock));
  endfunction

  function automatic void read(int id, longint addr, int len, int size, int burst = 1,
                               bit lock = 1'b0);
    push(make_burst(1'b0, id, addr, len, size, burst, lock));
  endfunction

  // Random strobes: full, random partial, or none at all
  function automatic bit [BUS_BYTES-1:0] random_strobe();
    int pick;
    pick = $urandom_range(99);
    if (pick < zero_strobe_pct) return '0;
    if (pick < zero_strobe_pct + partial_pct)
      return {$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(),
              $urandom(), $urandom()};
    return '1;
  endfunction

  function automatic void random_burst();
    io_burst_t b;
    line_op_t  ops[$];
    longint    lines[$];
    longint    line;
    longint    bytes;
    longint    offset;
    int        kind;
    bit        write;
    bit        full;
    if (hot.size() == 0) return;
    write = $urandom_range(99) < write_pct;
    if (write && writes_open.size() >= max_writes) return;
    if (!write && reads_open.size() + ar_queue.size() >= max_reads) return;

    line = hot[$urandom_range(hot.size() - 1)];
    b.write = write;
    b.expect_error = 1'b0;
    b.id    = id_base + $urandom_range(id_count - 1);
    b.lock  = $urandom_range(99) < lock_pct;
    b.size  = ($urandom_range(99) < narrow_pct) ? $urandom_range(4) : 5;
    bytes   = longint'(1) << b.size;
    kind    = $urandom_range(99);
    full = write && $urandom_range(99) < full_line_pct;
    if (full) begin
      // Whole lines, one or two, with every byte strobed
      b.burst = 1;
      b.size  = 5;
      b.len   = $urandom_range(1) ? 1 : 3;
      b.addr  = line << 6;
    end else if (kind < refused_pct) begin
      // Refused shapes: FIXED, reserved type, oversize, bad WRAP length or alignment
      case ($urandom_range(4))
        0: begin
          b.burst = 0;
          b.len   = $urandom_range(7);
        end
        1: begin
          b.burst = 3;
          b.len   = $urandom_range(7);
        end
        2: begin
          b.burst = 1;
          b.size  = 6 + $urandom_range(1);
          b.len   = $urandom_range(3);
        end
        3: begin
          b.burst = 2;
          b.len   = 2 + 2 * $urandom_range(6);
        end
        default: begin
          b.burst = 2;
          b.size  = 1 + $urandom_range(4);
          b.len   = 3;
        end
      endcase
      b.addr = (line << 6) + $urandom_range(63);
      if (b.burst == 2 && b.len == 3) b.addr = (line << 6) | longint'(b.size == 1 ? 1 : 2);
    end else if (kind < refused_pct + wrap_pct) begin
      b.burst = 2;
      case ($urandom_range(3))
        0: b.len = 1;
        1: b.len = 3;
        2: b.len = 7;
        default: b.len = 15;
      endcase
      b.addr = (line << 6) + ($urandom_range(63) & ~(bytes - 1));
    end else begin
      b.burst = 1;
      offset  = $urandom_range(63);
      if ($urandom_range(99) >= unaligned_pct) offset &= ~(bytes - 1);
      b.addr = (line << 6) + offset;
      b.len  = $urandom_range(max_len);
      // Stay inside the 4 KiB page
      while (b.len > 0 && (b.addr & 4095) + bytes * (b.len + 1) > 4096) b.len--;
    end

    b.data = new[write ? b.len + 1 : 0];
    b.strb = new[write ? b.len + 1 : 0];
    for (int i = 0; i < b.data.size(); i++) begin
      b.data[i] = {$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(),
                   $urandom(), $urandom()};
      b.strb[i] = full ? '1 : random_strobe();
    end

    // A write may not meet an open write of another ID on any of its lines
    if (write && !is_refused(b)) begin
      line_ops(b, ops);
      foreach (ops[k]) lines.push_back(ops[k].line);
      if (!lines_free_for(lines, b.id)) begin
        foreach (lines[k]) begin
          if (writers.exists(lines[k]) && writers[lines[k]] > 0) b.id = writer_id[lines[k]];
        end
        if (!lines_free_for(lines, b.id)) return;
      end
    end
    push(b);
  endfunction

  // Responses

  function automatic void take_b();
    int index;
    int cancelled;
    index = -1;
    b_count++;
    foreach (writes_open[k]) begin
      if (index < 0 && writes_open[k].burst.id == int'(m_bid)) index = k;
    end
    if (index < 0) begin
      fail($sformatf("B with ID %0h and no write open", m_bid));
      return;
    end
    if (!writes_open[index].data_sent)
      fail($sformatf("B with ID %0h before all the data of its burst", m_bid));
    if (m_bresp == RESP_EXOKAY) fail($sformatf("EXOKAY on B of ID %0h", m_bid));
    if (writes_open[index].refused) begin
      if (m_bresp != RESP_SLVERR)
        fail($sformatf("refused write of ID %0h at %0h answered %0d", m_bid,
                       writes_open[index].burst.addr, m_bresp));
    end else begin
      // The model knows which line writes of the burst were cancelled
      cancelled = hyl_ref_io_write_done(writes_open[index].burst.serial, cycle);
      if (cancelled < 0) ref_check(1);
      if (m_bresp != RESP_OKAY) slverr_writes++;
      if (cancelled > 0) cancelled_writes++;
      if (cancelled > 0 && m_bresp != RESP_SLVERR)
        fail($sformatf("write of ID %0h at %0h with %0d cancelled lines answered %0d", m_bid,
                       writes_open[index].burst.addr, cancelled, m_bresp));
      if (cancelled == 0 && m_bresp != RESP_OKAY)
        fail($sformatf("write of ID %0h at %0h len %0d with every line committed answered %0d",
                       m_bid, writes_open[index].burst.addr, writes_open[index].burst.len,
                       m_bresp));
      if (writes_open[index].burst.expect_error && cancelled == 0)
        fail($sformatf("write of ID %0h at %0h that must fail was committed", m_bid,
                       writes_open[index].burst.addr));
      if (cancelled > 0 && !writes_open[index].burst.expect_error && !errors_allowed)
        fail($sformatf("write of ID %0h at %0h cancelled without an injected error", m_bid,
                       writes_open[index].burst.addr));
    end
    if (cycle - writes_open[index].created > longest_write)
      longest_write = cycle - writes_open[index].created;
    foreach (writes_open[index].lines[k]) writers[writes_open[index].lines[k]]--;
    if (trace_all)
      $display("cycle %0d I/O B ID %0h resp %0d for write at %0h", cycle, m_bid, m_bresp,
               writes_open[index].burst.addr);
    writes_open.delete(index);
  endfunction

  // Each R beat shows the half of the line that holds its address, so every
  // beat of a line operation is checked against the one value it read
  function automatic void take_r();
    int     half;
    longint address;
    bit [255:0] previous;
    r_beats++;
    if (reads_open.size() == 0) begin
      fail($sformatf("R beat with ID %0h and no read open", m_rid));
      return;
    end
    if (int'(m_rid) != reads_open[0].burst.id)
      fail($sformatf("R beat with ID %0h where the oldest read has ID %0h", m_rid,
                     reads_open[0].burst.id));
    if (m_rlast != (reads_open[0].beat == reads_open[0].burst.len))
      fail($sformatf("RLAST %0d on beat %0d of a %0d-beat read", m_rlast, reads_open[0].beat,
                     reads_open[0].burst.len + 1));
    if (m_rresp == RESP_EXOKAY) fail("EXOKAY on R");

    if (reads_open[0].refused) begin
      if (m_rresp != RESP_SLVERR || m_rdata != '0)
        fail($sformatf("refused read at %0h beat %0d: resp %0d data %0h", reads_open[0].burst.addr,
                       reads_open[0].beat, m_rresp, m_rdata));
    end else begin
      address = beat_address(reads_open[0].burst, reads_open[0].beat);
      half = int'(address[5]);
      if (m_rresp != RESP_OKAY) begin
        slverr_reads++;
        if (!errors_allowed)
          fail($sformatf("read of line %0h answered %0d", address >> 6, m_rresp));
        if (m_rdata != '0) fail($sformatf("read of line %0h with SLVERR and data", address >> 6));
        reads_open[0].failed = 1'b1;
      end else begin
        previous = reads_open[0].seen[half*256+:256];
        if (reads_open[0].lanes[half*BUS_BYTES] && previous != m_rdata)
          fail($sformatf("two beats of one read of line %0h disagree", address >> 6));
        reads_open[0].seen[half*256+:256] = m_rdata;
        for (int k = 0; k < BUS_BYTES; k++) reads_open[0].lanes[half*BUS_BYTES+k] = 1'b1;
      end
      if (reads_open[0].beat == reads_open[0].ops[reads_open[0].op].last_beat) begin
        longint line;
        line = reads_open[0].ops[reads_open[0].op].line;
        if (io_tracing(line))
          io_trace(line, $sformatf("read ID %0h lanes %016h", m_rid, reads_open[0].lanes));
        line_reads++;
        // A failed line is still taken off the model's list, unchecked
        ref_check(hyl_ref_io_read_check(line, reads_open[0].seen,
                                        reads_open[0].failed ? 0 : reads_open[0].lanes, cycle));
        reads_open[0].op++;
        reads_open[0].seen   = '0;
        reads_open[0].lanes  = 0;
        reads_open[0].failed = 1'b0;
      end
    end

    if (reads_open[0].beat == reads_open[0].burst.len) begin
      if (cycle - reads_open[0].created > longest_read)
        longest_read = cycle - reads_open[0].created;
      void'(reads_open.pop_front());
    end else begin
      reads_open[0].beat++;
    end
  endfunction

  function automatic void reset_model();
    aw_queue.delete();
    w_queue.delete();
    ar_queue.delete();
    writes_open.delete();
    reads_open.delete();
    writers.delete();
    writer_id.delete();
    w_beat  = 0;
    aw_busy = 1'b0;
    ar_busy = 1'b0;
    w_busy  = 1'b0;
  endfunction

  function automatic void drive_aw();
    io_burst_t b;
    b = aw_queue[0];
    m_awvalid <= 1'b1;
    m_awid    <= b.id[`HYL_IO_ID_W-1:0];
    m_awaddr  <= b.addr[`HYL_PA_W-1:0];
    m_awlen   <= b.len[7:0];
    m_awsize  <= b.size[2:0];
    m_awburst <= b.burst[1:0];
    m_awlock  <= b.lock;
    m_awcache <= 4'($urandom());
    m_awprot  <= 3'($urandom());
  endfunction

  function automatic void drive_ar();
    io_burst_t b;
    b = ar_queue[0];
    m_arvalid <= 1'b1;
    m_arid    <= b.id[`HYL_IO_ID_W-1:0];
    m_araddr  <= b.addr[`HYL_PA_W-1:0];
    m_arlen   <= b.len[7:0];
    m_arsize  <= b.size[2:0];
    m_arburst <= b.burst[1:0];
    m_arlock  <= b.lock;
    m_arcache <= 4'($urandom());
    m_arprot  <= 3'($urandom());
  endfunction

  function automatic void drive_w();
    m_wvalid <= 1'b1;
    m_wdata  <= w_queue[0].data[w_beat];
    m_wstrb  <= w_queue[0].strb[w_beat];
    m_wlast  <= (w_beat == w_queue[0].len);
  endfunction

  always @(posedge clk) begin
    if (!seeded) begin
      void'($urandom(tb_seed * 613 + 17));
      seeded = 1'b1;
    end

    if (rst) begin
      // Bursts queued during reset wait for its end when keep_in_reset is set
      if (keep_in_reset) begin
        aw_busy = 1'b0;
        ar_busy = 1'b0;
        w_busy  = 1'b0;
        w_beat  = 0;
      end else begin
        reset_model();
      end
      m_awvalid <= 1'b0;
      m_wvalid  <= 1'b0;
      m_arvalid <= 1'b0;
      m_bready  <= 1'b0;
      m_rready  <= 1'b0;
      m_awid    <= '0;
      m_awaddr  <= '0;
      m_awlen   <= '0;
      m_awsize  <= '0;
      m_awburst <= '0;
      m_awlock  <= 1'b0;
      m_awcache <= '0;
      m_awprot  <= '0;
      m_wdata   <= '0;
      m_wstrb   <= '0;
      m_wlast   <= 1'b0;
      m_arid    <= '0;
      m_araddr  <= '0;
      m_arlen   <= '0;
      m_arsize  <= '0;
      m_arburst <= '0;
      m_arlock  <= 1'b0;
      m_arcache <= '0;
      m_arprot  <= '0;
    end else begin
      // Responses
      if (m_bvalid && m_bready) take_b();
      if (m_rvalid && m_rready) take_r();

      // Address and data handshakes
      if (m_awvalid && m_awready) begin
        void'(aw_queue.pop_front());
        aw_busy = 1'b0;
      end
      if (m_arvalid && m_arready) begin
        read_t read;
        read.burst   = ar_queue.pop_front();
        read.refused = is_refused(read.burst);
        read.beat    = 0;
        read.op      = 0;
        read.seen    = '0;
        read.lanes   = 0;
        read.failed  = 1'b0;
        read.created = cycle;
        if (!read.refused) line_ops(read.burst, read.ops);
        reads_open.push_back(read);
        ar_busy = 1'b0;
      end
      if (m_wvalid && m_wready) begin
        if (w_beat == w_queue[0].len) begin
          foreach (writes_open[k]) begin
            if (writes_open[k].burst.serial == w_queue[0].serial) writes_open[k].data_sent = 1'b1;
          end
          void'(w_queue.pop_front());
          w_beat = 0;
        end else begin
          w_beat++;
        end
        w_busy = 1'b0;
      end

      // New random bursts
      if (random_on && $urandom_range(99) < issue_pct) random_burst();

      // Valid stays up until its handshake, and W may lead its AW
      if (!aw_busy) begin
        if (aw_queue.size() > 0) begin
          drive_aw();
          aw_busy = 1'b1;
        end else begin
          m_awvalid <= 1'b0;
        end
      end
      if (!ar_busy) begin
        if (ar_queue.size() > 0) begin
          drive_ar();
          ar_busy = 1'b1;
        end else begin
          m_arvalid <= 1'b0;
        end
      end
      if (!w_busy) begin
        if (w_queue.size() > 0) begin
          drive_w();
          w_busy = 1'b1;
        end else begin
          m_wvalid <= 1'b0;
        end
      end

      m_bready <= $urandom_range(99) < bready_pct;
      m_rready <= $urandom_range(99) < rready_pct;

      // Every burst ends within the retirement bound
      if (max_age > 0) begin
        if (writes_open.size() > 0 && cycle - writes_open[0].created == max_age)
          fail($sformatf("write of ID %0h at %0h open for %0d cycles", writes_open[0].burst.id,
                         writes_open[0].burst.addr, max_age));
        if (reads_open.size() > 0 && cycle - reads_open[0].created == max_age)
          fail($sformatf("read of ID %0h at %0h open for %0d cycles", reads_open[0].burst.id,
                         reads_open[0].burst.addr, max_age));
      end
    end
  end

  function automatic bit idle();
    return aw_queue.size() == 0 && w_queue.size() == 0 && ar_queue.size() == 0 &&
        writes_open.size() == 0 && reads_open.size() == 0;
  endfunction

  function automatic void report_open();
    foreach (writes_open[k])
      $display("  I/O write ID %0h addr %0h len %0d size %0d burst %0d since cycle %0d",
               writes_open[k].burst.id, writes_open[k].burst.addr, writes_open[k].burst.len,
               writes_open[k].burst.size, writes_open[k].burst.burst, writes_open[k].created);
    foreach (reads_open[k])
      $display("  I/O read ID %0h addr %0h len %0d size %0d burst %0d since cycle %0d, beat %0d",
               reads_open[k].burst.id, reads_open[k].burst.addr, reads_open[k].burst.len,
               reads_open[k].burst.size, reads_open[k].burst.burst, reads_open[k].created,
               reads_open[k].beat);
    $display("  I/O queued: AW %0d W %0d (beat %0d) AR %0d", aw_queue.size(), w_queue.size(),
             w_beat, ar_queue.size());
  endfunction

  function automatic void print_stats();
    $display("I/O: write bursts %0d read bursts %0d refused %0d locked %0d wrap %0d narrow %0d",
             write_bursts, read_bursts, refused_bursts, locked_bursts, wrap_bursts, narrow_bursts);
    $display("I/O: line writes %0d (full %0d) line reads %0d, B %0d R beats %0d, SLVERR writes %0d (cancelled %0d) reads %0d, longest write %0d read %0d cycles",
             line_writes, full_line_writes, line_reads, b_count, r_beats, slverr_writes,
             cancelled_writes, slverr_reads, longest_write, longest_read);
  endfunction

  // Master side of the AXI4 handshakes
  a_aw_stable :
  assert property (@(posedge clk) disable iff (rst) m_awvalid && !m_awready |=> m_awvalid &&
                   $stable({m_awid, m_awaddr, m_awlen, m_awsize, m_awburst, m_awlock}))
  else fail("AW changed before AWREADY");

  a_w_stable :
  assert property (@(posedge clk) disable iff (rst) m_wvalid && !m_wready |=> m_wvalid &&
                   $stable({m_wdata, m_wstrb, m_wlast}))
  else fail("W changed before WREADY");

  a_ar_stable :
  assert property (@(posedge clk) disable iff (rst) m_arvalid && !m_arready |=> m_arvalid &&
                   $stable({m_arid, m_araddr, m_arlen, m_arsize, m_arburst, m_arlock}))
  else fail("AR changed before ARREADY");

  // Slave side
  a_b_stable :
  assert property (@(posedge clk) disable iff (rst) m_bvalid && !m_bready |=> m_bvalid &&
                   $stable({m_bid, m_bresp}))
  else fail("B changed before BREADY");

  a_r_stable :
  assert property (@(posedge clk) disable iff (rst) m_rvalid && !m_rready |=> m_rvalid &&
                   $stable({m_rid, m_rdata, m_rresp, m_rlast}))
  else fail("R changed before RREADY");

endmodule
