`include "hyl_defs.vh"

// I/O bridge with a random AXI4 master and a home model on its fabric ports
module tb_io_bridge;

  localparam int DB = `HYL_IO_DATA_W / 8;
  localparam longint CYCLE_LIMIT = 4000000;
  localparam int STALL_LIMIT = 20000;
  localparam int REQ_DEPTH = 2;
  localparam int URSP_DEPTH = 2;
  localparam int SRSP_DEPTH = 2;
  localparam int UDAT_DEPTH = 2;
  localparam int SLOTS = 16;
  localparam int READS_WAITING = 16;
  localparam int HANDLES = 256;
  localparam int OWNERS = 4;
  localparam logic [1:0] BURST_FIXED = 2'b00;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [1:0] BURST_WRAP = 2'b10;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  typedef logic [`HYL_LINE_W-1:0] line_t;
  typedef logic [511:0] ldata_t;
  typedef logic [63:0] lmask_t;
  typedef logic [`HYL_IO_DATA_W-1:0] beat_t;

  // One line operation as the specification splits a burst
  class Run;
    int     burst_no;
    bit     write;
    line_t  line;
    lmask_t mask;
    ldata_t data;
    bit     full;
    int     last_beat;
    bit     complete;
    longint complete_cycle;
    bit     acquired;
    bit     ready_sent;
    longint ready_cycle;
    bit     ready_err;
    bit     cancelled;
    bit     committed;
    bit     done;
    bit     done_err;
    bit     delivered;
    ldata_t snap;
    bit     snap_err;
  endclass

  class Burst;
    int            no;
    bit            write;
    logic   [ 7:0] id;
    logic   [47:0] addr;
    logic   [ 7:0] len;
    logic   [ 2:0] size;
    logic   [ 1:0] burst;
    bit            lock;
    bit            err;
    logic   [47:0] beat_addr    [$];
    logic   [31:0] beat_lanes   [$];
    int            beat_run     [$];
    beat_t         wdata        [$];
    logic   [31:0] wstrb        [$];
    Run            runs         [$];
    int            beats_done;
    longint        accept_cycle;
  endclass

  // One line operation as the home sees it
  class Op;
    bit     write;
    bit     full;
    int     txid;
    line_t  line;
    Run     run;
    int     handle;
    longint due;
    bit     err;
    int     err_beats;
    ldata_t cur;
    int     rsp_kind;
    longint rsp_due;
    longint dat_due;
    bit     hdr;
    bit     cancel;
    int     beats;
    ldata_t cdata;
    longint data_cycle;
  endclass

  logic   clk = 1'b0;
  logic   rst = 1'b1;
  longint cycle = 0;

  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Design under test

  logic s_io_awvalid;
  wire s_io_awready;
  logic [`HYL_IO_ID_W-1:0] s_io_awid;
  logic [`HYL_PA_W-1:0] s_io_awaddr;
  logic [7:0] s_io_awlen;
  logic [2:0] s_io_awsize;
  logic [1:0] s_io_awburst;
  logic s_io_awlock;
  logic s_io_wvalid;
  wire s_io_wready;
  beat_t s_io_wdata;
  logic [DB-1:0] s_io_wstrb;
  logic s_io_wlast;
  wire s_io_bvalid;
  logic s_io_bready;
  wire [`HYL_IO_ID_W-1:0] s_io_bid;
  wire [1:0] s_io_bresp;
  logic s_io_arvalid;
  wire s_io_arready;
  logic [`HYL_IO_ID_W-1:0] s_io_arid;
  logic [`HYL_PA_W-1:0] s_io_araddr;
  logic [7:0] s_io_arlen;
  logic [2:0] s_io_arsize;
  logic [1:0] s_io_arburst;
  logic s_io_arlock;
  wire s_io_rvalid;
  logic s_io_rready;
  wire [`HYL_IO_ID_W-1:0] s_io_rid;
  wire [`HYL_IO_DATA_W-1:0] s_io_rdata;
  wire [1:0] s_io_rresp;
  wire s_io_rlast;

  wire m_req_valid;
  wire [`HYL_REQ_W-1:0] m_req_flit;
  logic m_req_credit;
  wire m_ursp_valid;
  wire [`HYL_URSP_W-1:0] m_ursp_flit;
  logic m_ursp_credit;
  wire m_srsp_valid;
  wire [`HYL_SRSP_W-1:0] m_srsp_flit;
  logic m_srsp_credit;
  wire m_udat_valid;
  wire [`HYL_UDAT_W-1:0] m_udat_flit;
  logic m_udat_credit;
  logic s_drsp_valid;
  logic [`HYL_DRSP_W-1:0] s_drsp_flit;
  wire s_drsp_credit;
  logic s_ddat_valid;
  logic [`HYL_DDAT_W-1:0] s_ddat_flit;
  wire s_ddat_credit;

  hyl_io_bridge u_dut (
      .clk          (clk),
      .rst          (rst),
      .s_io_awvalid (s_io_awvalid),
      .s_io_awready (s_io_awready),
      .s_io_awid    (s_io_awid),
      .s_io_awaddr  (s_io_awaddr),
      .s_io_awlen   (s_io_awlen),
      .s_io_awsize  (s_io_awsize),
      .s_io_awburst (s_io_awburst),
      .s_io_awlock  (s_io_awlock),
      .s_io_awcache (4'b0011),
      .s_io_awprot  (3'b000),
      .s_io_wvalid  (s_io_wvalid),
      .s_io_wready  (s_io_wready),
      .s_io_wdata   (s_io_wdata),
      .s_io_wstrb   (s_io_wstrb),
      .s_io_wlast   (s_io_wlast),
      .s_io_bvalid  (s_io_bvalid),
      .s_io_bready  (s_io_bready),
      .s_io_bid     (s_io_bid),
      .s_io_bresp   (s_io_bresp),
      .s_io_arvalid (s_io_arvalid),
      .s_io_arready (s_io_arready),
      .s_io_arid    (s_io_arid),
      .s_io_araddr  (s_io_araddr),
      .s_io_arlen   (s_io_arlen),
      .s_io_arsize  (s_io_arsize),
      .s_io_arburst (s_io_arburst),
      .s_io_arlock  (s_io_arlock),
      .s_io_arcache (4'b0011),
      .s_io_arprot  (3'b000),
      .s_io_rvalid  (s_io_rvalid),
      .s_io_rready  (s_io_rready),
      .s_io_rid     (s_io_rid),
      .s_io_rdata   (s_io_rdata),
      .s_io_rresp   (s_io_rresp),
      .s_io_rlast   (s_io_rlast),
      .m_req_valid  (m_req_valid),
      .m_req_flit   (m_req_flit),
      .m_req_credit (m_req_credit),
      .m_ursp_valid (m_ursp_valid),
      .m_ursp_flit  (m_ursp_flit),
      .m_ursp_credit(m_ursp_credit),
      .m_srsp_valid (m_srsp_valid),
      .m_srsp_flit  (m_srsp_flit),
      .m_srsp_credit(m_srsp_credit),
      .m_udat_valid (m_udat_valid),
      .m_udat_flit  (m_udat_flit),
      .m_udat_credit(m_udat_credit),
      .s_drsp_valid (s_drsp_valid),
      .s_drsp_flit  (s_drsp_flit),
      .s_drsp_credit(s_drsp_credit),
      .s_ddat_valid (s_ddat_valid),
      .s_ddat_flit  (s_ddat_flit),
      .s_ddat_credit(s_ddat_credit)
  );

  // ---------------------------------------------------------------------------
  // Traffic knobs, set per phase

  int gen_w_pct = 0;
  int gen_r_pct = 0;
  int w_out_max = 24;
  int r_out_max = 24;
  int one_write_id = 0;
  int random_read_ids = 0;
  int hot_pct = 50;
  int full_size_pct = 50;
  int wrap_pct = 15;
  int fixed_pct = 3;
  int bad_pct = 2;
  int lock_pct = 10;
  int long_pct = 5;
  int line_pct = 30;
  int strb_all_pct = 70;
  int strb_none_pct = 3;
  int strb_junk_pct = 3;
  int unaligned_pct = 20;
  int aw_valid_pct = 70;
  int w_valid_pct = 80;
  int ar_valid_pct = 70;
  int bready_pct = 70;
  int rready_pct = 70;
  int serve_min = 1;
  int serve_max = 40;
  int wserve_min = 1;
  int wserve_max = 40;
  int ready_min = 1;
  int ready_max = 30;
  int done_min = 1;
  int done_max = 40;
  int credit_delay_max = 3;
  int ack_credit_delay = 0;
  int rerr_pct = 0;
  int ready_err_pct = 0;
  int done_err_pct = 0;

  // ---------------------------------------------------------------------------
  // Reference state

  logic [7:0] write_ids[OWNERS] = '{8'h00, 8'h01, 8'h5a, 8'hff};
  logic [7:0] read_ids[OWNERS] = '{8'h00, 8'h02, 8'h80, 8'hfe};

  ldata_t mem[line_t];
  bit locked[line_t];
  Run all_write_runs[$];
  int burst_counter = 0;

  // Master side
  Burst aw_q[$];
  Burst w_q[$];
  Burst ar_q[$];
  Burst b_pend[256][$];
  Burst r_pend[256][$];
  Run exp_reads[$];
  Run wr_pend[OWNERS][$];
  Run last_acq[OWNERS];
  int w_beat = 0;
  int w_outstanding = 0;
  int r_outstanding = 0;
  bit aw_hold = 0;
  bit w_hold = 0;
  bit ar_hold = 0;

  // Home side
  Op pend[$];
  Op drsp_q[$];
  Op ddat_q[$];
  Op ddat_cur;
  Op txid_op[64];
  Op handle_op[HANDLES];
  int drsp_credits = 0;
  int ddat_credits = 0;

  // Upstream credits owed to the bridge, by due cycle
  longint req_owed[$];
  longint ursp_owed[$];
  longint srsp_owed[$];
  longint udat_owed[$];
  int req_held = 0;
  int ursp_held = 0;
  int srsp_held = 0;
  int udat_held = 0;
  longint init_due = 0;
  bit init_pending = 1;

  // Statistics
  int errors = 0;
  longint last_progress = 0;
  int reads_in_flight = 0;
  int writes_in_flight = 0;
  int max_reads_in_flight = 0;
  int max_writes_in_flight = 0;
  int reads_waiting = 0;
  int max_reads_waiting = 0;
  longint n_bursts_r = 0;
  longint n_bursts_w = 0;
  longint n_err_bursts = 0;
  longint n_wrap = 0;
  longint n_narrow = 0;
  longint n_full_ops = 0;
  longint n_part_ops = 0;
  longint n_cancel = 0;
  longint n_read_err = 0;
  longint n_done_err = 0;
  longint n_slverr_b = 0;
  longint n_lock = 0;
  longint n_revisit = 0;
  longint r_beats = 0;
  longint w_beats = 0;
  bit measuring = 0;
  bit prev_rst = 1;
  longint meas_cycles = 0;
  longint meas_r_beats = 0;
  longint meas_w_beats = 0;

  // ---------------------------------------------------------------------------
  // Helpers

  task automatic fail(string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  function automatic bit chance(int pct);
    return ($urandom % 100) < pct;
  endfunction

  function automatic int rand_range(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic beat_t rand_beat();
    beat_t d;
    for (int k = 0; k < `HYL_IO_DATA_W / 32; k++) d[k*32+:32] = $urandom;
    return d;
  endfunction

  function automatic ldata_t init_value(line_t line);
    ldata_t d;
    for (int k = 0; k < 8; k++) d[k*64+:64] = {22'h15a5a5, line} ^ (64'(k) << 56);
    return d;
  endfunction

  function automatic ldata_t mem_value(line_t line);
    return mem.exists(line) ? mem[line] : init_value(line);
  endfunction

  function automatic ldata_t merge(ldata_t base, lmask_t mask, ldata_t data);
    ldata_t d = base;
    for (int k = 0; k < 64; k++) if (mask[k]) d[k*8+:8] = data[k*8+:8];
    return d;
  endfunction

  function automatic int owner_of(line_t line);
    return int'(line[9:8]);
  endfunction

  // ---------------------------------------------------------------------------
  // Burst planning, from the AXI address rules and the specification's split

  function automatic void plan(Burst b);
    longint nb = longint'(1) << b.size;
    longint n = longint'(b.len) + 1;
    longint start = longint'(b.addr);
    longint aligned;
    Run cur;
    int first_half;
    int prev_half;
    line_t prev_line;

    b.err = (b.burst == BURST_FIXED) || (b.burst == 2'b11) || (b.size > 3'd5) ||
        ((b.burst == BURST_WRAP) && (!(n inside {2, 4, 8, 16}) || (start % nb != 0)));
    if (b.err) return;
    aligned = (start / nb) * nb;
    cur = null;
    for (int i = 0; i < n; i++) begin
      longint a;
      longint a_aligned;
      logic [31:0] lanes;
      line_t line;
      int half;
      if (b.burst == BURST_INCR) begin
        a = (i == 0) ? start : aligned + i * nb;
      end else begin
        longint total = nb * n;
        longint boundary = (start / total) * total;
        a = boundary + ((start - boundary + i * nb) % total);
      end
      a_aligned = (a / nb) * nb;
      lanes = '0;
      for (longint k = a % 32; k <= (a_aligned % 32) + nb - 1; k++) lanes[k] = 1'b1;
      b.beat_addr.push_back(a[47:0]);
      b.beat_lanes.push_back(lanes);
      line = a[47:6];
      half = int'(a[5]);
      if (cur == null || line != prev_line ||
          (b.write && half != prev_half && half == first_half)) begin
        if (cur != null && line == prev_line) n_revisit++;
        cur = new;
        cur.burst_no = b.no;
        cur.write = b.write;
        cur.line = line;
        cur.mask = '0;
        cur.data = '0;
        b.runs.push_back(cur);
        first_half = half;
      end
      cur.last_beat = i;
      b.beat_run.push_back(b.runs.size() - 1);
      prev_line = line;
      prev_half = half;
    end
  endfunction

  function automatic Burst gen_burst(bit write);
    Burst b = new;
    int owner;
    int nb;
    int pick;
    logic [11:0] offset;
    b.no = burst_counter++;
    b.write = write;
    owner = (write && one_write_id != 0) ? 0 : int'($urandom % OWNERS);
    if (write) b.id = write_ids[owner];
    else if (random_read_ids != 0) b.id = 8'($urandom);
    else b.id = read_ids[$urandom%OWNERS];

    // Type and size
    pick = int'($urandom % 100);
    if (pick < fixed_pct) b.burst = BURST_FIXED;
    else if (pick < fixed_pct + bad_pct / 2) b.burst = 2'b11;
    else if (pick < fixed_pct + bad_pct / 2 + wrap_pct) b.burst = BURST_WRAP;
    else b.burst = BURST_INCR;
    if (chance(bad_pct)) b.size = 3'(rand_range(6, 7));
    else if (chance(full_size_pct)) b.size = 3'd5;
    else b.size = 3'($urandom % 6);
    nb = 1 << (b.size > 5 ? 5 : b.size);

    // Address: writes stay in their ID's region, reads go anywhere
    if (chance(hot_pct)) begin
      int hot = int'($urandom % 4);
      offset = {6'(hot == 3 ? 63 : hot), 6'($urandom)};
    end else begin
      offset = 12'($urandom);
    end
    if (!chance(unaligned_pct) || b.burst != BURST_INCR) offset = offset & ~12'(nb - 1);
    if (chance(line_pct) && b.burst == BURST_INCR) offset = offset & ~12'h3f;
    b.addr = {($urandom % 2) ? 32'h0000_0001 : 32'h8000_7ff3, 2'(owner), 2'($urandom), offset};

    // Length
    if (b.burst == BURST_WRAP) begin
      b.len = 8'((2 << ($urandom % 4)) - 1);
      if (chance(bad_pct * 4)) begin
        if ($urandom % 2) b.len = 8'($urandom % 16);
        else b.addr[0] = 1'b1;
      end
    end else if (b.burst == BURST_FIXED || b.burst == 2'b11) begin
      b.len = 8'($urandom % 16);
    end else begin
      int max_beats = (4096 - (int'(offset) & ~(nb - 1))) / nb;
      int want;
      if (chance(long_pct)) want = rand_range(1, 256);
      else if (chance(line_pct)) want = 64 / nb;
      else want = rand_range(1, 8);
      if (want > max_beats) want = max_beats;
      b.len = 8'(want - 1);
    end
    b.lock = chance(lock_pct);
    plan(b);

    // Write data and the bytes each line operation writes
    if (write) begin
      for (int i = 0; i <= int'(b.len); i++) begin
        logic [31:0] lanes = b.err ? 32'hffff_ffff : b.beat_lanes[i];
        logic [31:0] strb;
        beat_t data = rand_beat();
        if (chance(strb_all_pct)) strb = lanes;
        else if (chance(strb_none_pct)) strb = '0;
        else strb = lanes & $urandom;
        if (chance(strb_junk_pct)) strb = strb | $urandom;
        b.wdata.push_back(data);
        b.wstrb.push_back(strb);
        if (!b.err) begin
          Run r = b.runs[b.beat_run[i]];
          logic [47:0] a = b.beat_addr[i];
          for (int k = 0; k < 32; k++) begin
            if (strb[k] && lanes[k]) begin
              int offs = int'(a[5]) * 32 + k;
              r.mask[offs] = 1'b1;
              r.data[offs*8+:8] = data[k*8+:8];
            end
          end
        end
      end
      foreach (b.runs[j]) b.runs[j].full = &b.runs[j].mask;
    end

    if (b.err) n_err_bursts++;
    if (b.burst == BURST_WRAP) n_wrap++;
    if (b.size < 5) n_narrow++;
    if (b.lock) n_lock++;
    return b;
  endfunction

  // ---------------------------------------------------------------------------
  // Flits

  function automatic logic [`HYL_DRSP_W-1:0] drsp_flit(Op op, bit done);
    logic [`HYL_DRSP_W-1:0] f = '0;
    f[`HYL_DRSP_OP] = done ? `HYL_DRSP_IO_DONE : `HYL_DRSP_IO_READY;
    f[`HYL_DRSP_TXID] = 6'(op.txid);
    f[`HYL_DRSP_SLICE] = 3'(op.handle >> 5);
    f[`HYL_DRSP_ENTRY] = 5'(op.handle);
    f[`HYL_DRSP_ERR] = done ? op.run.done_err : op.err;
    return f;
  endfunction

  function automatic logic [`HYL_DDAT_W-1:0] ddat_flit(Op op, int beat);
    logic [`HYL_DDAT_W-1:0] f = '0;
    f[`HYL_DDAT_TXID]  = 6'(op.txid);
    f[`HYL_DDAT_SLICE] = 3'(op.handle >> 5);
    f[`HYL_DDAT_ENTRY] = 5'(op.handle);
    f[`HYL_DDAT_GRANT] = `HYL_GRANT_NONE;
    f[`HYL_DDAT_ERR]   = op.err && ((op.err_beats >> beat) & 1);
    f[`HYL_DDAT_BEAT]  = 1'(beat);
    f[`HYL_DDAT_DATA]  = op.cur[beat*256+:256];
    return f;
  endfunction

  function automatic int alloc_handle();
    int h;
    do h = int'($urandom % HANDLES); while (handle_op[h] != null);
    return h;
  endfunction

  // ---------------------------------------------------------------------------
  // Reset of the models. Every transaction in flight is dropped, and only
  // commits the home has taken stay in memory.

  task automatic reset_models();
    aw_q.delete();
    w_q.delete();
    ar_q.delete();
    for (int i = 0; i < 256; i++) begin
      b_pend[i].delete();
      r_pend[i].delete();
    end
    exp_reads.delete();
    for (int o = 0; o < OWNERS; o++) begin
      wr_pend[o].delete();
      last_acq[o] = null;
    end
    w_beat = 0;
    w_outstanding = 0;
    r_outstanding = 0;
    aw_hold = 0;
    w_hold = 0;
    ar_hold = 0;
    pend.delete();
    drsp_q.delete();
    ddat_q.delete();
    ddat_cur = null;
    for (int t = 0; t < 64; t++) txid_op[t] = null;
    for (int h = 0; h < HANDLES; h++) handle_op[h] = null;
    locked.delete();
    drsp_credits = 0;
    ddat_credits = 0;
    req_owed.delete();
    ursp_owed.delete();
    srsp_owed.delete();
    udat_owed.delete();
    req_held = 0;
    ursp_held = 0;
    srsp_held = 0;
    udat_held = 0;
    reads_in_flight = 0;
    writes_in_flight = 0;
    reads_waiting = 0;
    init_pending = 1;
    init_due = cycle + rand_range(10, 300);
  endtask

  // ---------------------------------------------------------------------------
  // Upstream: what the bridge sent in the cycle that ends now

  task automatic take_credit(ref int held, input int depth, ref longint owed[$], input string name,
                             input int extra_delay = 0);
    held++;
    if (held > depth) fail($sformatf("%s sent without a credit", name));
    owed.push_back(cycle + longint'(extra_delay + rand_range(0, credit_delay_max)));
  endtask

  task automatic observe_req(longint t);
    logic [2:0] opc = m_req_flit[`HYL_REQ_OP];
    int txid = int'(m_req_flit[`HYL_REQ_TXID]);
    line_t line = m_req_flit[`HYL_REQ_LINE];
    Op op;
    take_credit(req_held, REQ_DEPTH, req_owed, "request");
    if (txid_op[txid] != null) fail($sformatf("txid %0d reused while in flight", txid));
    op = new;
    op.txid = txid;
    op.line = line;
    op.due = (opc == `HYL_REQ_IO_READ) ? t + longint'(rand_range(serve_min, serve_max)) :
        t + longint'(rand_range(wserve_min, wserve_max));
    if (opc == `HYL_REQ_IO_READ) begin
      op.write = 0;
      if (exp_reads.size() == 0) begin
        fail($sformatf("IoRead of %h with no read expected", line));
        return;
      end
      op.run = exp_reads.pop_front();
      if (op.run.line != line)
        fail($sformatf("IoRead of %h where the next line read is %h", line, op.run.line));
      reads_in_flight++;
      if (reads_in_flight > max_reads_in_flight) max_reads_in_flight = reads_in_flight;
    end else if (opc == `HYL_REQ_IO_WRITE_FULL || opc == `HYL_REQ_IO_WRITE_PART) begin
      int o = owner_of(line);
      Run r;
      op.write = 1;
      op.full  = (opc == `HYL_REQ_IO_WRITE_FULL);
      if (wr_pend[o].size() == 0) begin
        fail($sformatf("IoWrite of %h with no write of its ID waiting", line));
        return;
      end
      r = wr_pend[o].pop_front();
      op.run = r;
      if (r.line != line)
        fail($sformatf("IoWrite of %h where ID %h writes %h next", line, write_ids[o], r.line));
      if (!r.complete || r.complete_cycle >= t)
        fail($sformatf("IoWrite of %h before all its data was taken", line));
      if (op.full != r.full)
        fail($sformatf("IoWrite of %h full %0b, expected %0b", line, op.full, r.full));
      if (last_acq[o] != null && (!last_acq[o].ready_sent || last_acq[o].ready_cycle >= t))
        fail($sformatf("IoWrite of %h before the previous write of its ID had IoReady", line));
      r.acquired  = 1;
      last_acq[o] = r;
      if (r.full) n_full_ops++;
      else n_part_ops++;
      writes_in_flight++;
      if (writes_in_flight > max_writes_in_flight) max_writes_in_flight = writes_in_flight;
    end else begin
      fail($sformatf("request opcode %0d", opc));
      return;
    end
    if (m_req_flit[`HYL_REQ_COS] != 2'b00) fail("request with a class of service");
    txid_op[txid] = op;
    pend.push_back(op);
  endtask

  task automatic observe_ursp(longint t);
    logic [1:0] opc = m_ursp_flit[`HYL_URSP_OP];
    int h = {m_ursp_flit[`HYL_URSP_SLICE], m_ursp_flit[`HYL_URSP_ENTRY]};
    Op op = handle_op[h];
    take_credit(ursp_held, URSP_DEPTH, ursp_owed, "response");
    if (m_ursp_flit[`HYL_URSP_LINE] != '0) fail("IoCommit or IoCancel with a line address");
    if (op == null || !op.write || !op.run.ready_sent || op.hdr) begin
      fail($sformatf(
           "response %0d to slice %0d entry %0d, no write waiting for it", opc, h >> 5, h & 31));
      return;
    end
    if (opc == `HYL_URSP_IO_CANCEL) begin
      if (!op.err) fail($sformatf("IoCancel of %h after a good IoReady", op.line));
      op.hdr = 1;
      op.cancel = 1;
    end else if (opc == `HYL_URSP_IO_COMMIT) begin
      if (op.err) fail($sformatf("IoCommit of %h after IoReady with err", op.line));
      op.hdr = 1;
    end else begin
      fail($sformatf("upstream response opcode %0d from the bridge", opc));
      return;
    end
    if (op.cancel) begin
      op.run.cancelled = 1;
      n_cancel++;
      finish_write(op, t);
    end else if (op.beats == 2) begin
      commit(op, t);
    end
  endtask

  task automatic observe_udat(longint t);
    int h = {m_udat_flit[`HYL_UDAT_SLICE], m_udat_flit[`HYL_UDAT_ENTRY]};
    int beat = int'(m_udat_flit[`HYL_UDAT_BEAT]);
    Op  op = handle_op[h];
    take_credit(udat_held, UDAT_DEPTH, udat_owed, "data beat");
    if (m_udat_flit[`HYL_UDAT_KIND] != `HYL_UDAT_IO_WRITE) fail("data beat of another kind");
    if (op == null || !op.write || !op.run.ready_sent || op.err) begin
      fail($sformatf("data beat to slice %0d entry %0d, no write waiting for it", h >> 5, h & 31));
      return;
    end
    if (beat != op.beats) fail($sformatf("data beat %0d of %h out of order", beat, op.line));
    op.cdata[beat*256+:256] = m_udat_flit[`HYL_UDAT_DATA];
    op.beats++;
    if (op.beats == 2 && op.hdr) commit(op, t);
  endtask

  task automatic observe_srsp(longint t);
    int h = {m_srsp_flit[`HYL_SRSP_SLICE], m_srsp_flit[`HYL_SRSP_ENTRY]};
    Op  op = handle_op[h];
    take_credit(srsp_held, SRSP_DEPTH, srsp_owed, "snoop response", ack_credit_delay);
    if (m_srsp_flit[`HYL_SRSP_KIND] != `HYL_SRSP_COMP_ACK) begin
      fail("snoop response from the bridge");
      return;
    end
    if (op == null || op.write || !op.run.delivered || op.data_cycle >= t) begin
      fail($sformatf("CompAck to slice %0d entry %0d before its read data", h >> 5, h & 31));
      return;
    end
    handle_op[h] = null;
    txid_op[op.txid] = null;
    reads_in_flight--;
  endtask

  // ---------------------------------------------------------------------------
  // Home

  task automatic commit(Op op, longint t);
    ldata_t expect_data = op.full ? op.run.data : merge(op.cur, op.run.mask, op.run.data);
    if (op.cdata !== expect_data) begin
      for (int k = 0; k < 64; k++)
      if (op.cdata[k*8+:8] !== expect_data[k*8+:8])
        $display(
            "  byte %0d: committed %h, expected %h (strobed %0b)",
            k,
            op.cdata[k*8+:8],
            expect_data[k*8+:8],
            op.run.mask[k]
        );
      fail($sformatf("IoCommit of %h carries the wrong line", op.line));
    end
    mem[op.line] = op.cdata;
    op.run.committed = 1;
    finish_write(op, t);
  endtask

  task automatic finish_write(Op op, longint t);
    locked.delete(op.line);
    op.run.done_err = chance(done_err_pct);
    if (op.run.done_err) n_done_err++;
    op.rsp_kind = 1;
    op.rsp_due  = t + longint'(rand_range(done_min, done_max));
    drsp_q.push_back(op);
  endtask

  task automatic serve(longint now);
    bit blocked[line_t];
    Op keep[$];
    foreach (pend[i]) begin
      Op op = pend[i];
      if (op.due > now || locked.exists(op.line) || blocked.exists(op.line)) begin
        blocked[op.line] = 1;
        keep.push_back(op);
        continue;
      end
      op.handle = alloc_handle();
      handle_op[op.handle] = op;
      op.err_beats = rand_range(1, 3);
      if (!op.write) begin
        op.cur = mem_value(op.line);
        op.err = chance(rerr_pct);
        if (op.err) n_read_err++;
        op.dat_due = now + longint'(rand_range(0, ready_max));
        ddat_q.push_back(op);
      end else begin
        locked[op.line] = 1;
        op.err = chance(ready_err_pct);
        op.run.ready_err = op.err;
        if (op.full) begin
          op.rsp_kind = 0;
          op.rsp_due  = now + longint'(rand_range(ready_min, ready_max));
          drsp_q.push_back(op);
        end else begin
          op.cur = mem_value(op.line);
          op.dat_due = now + longint'(rand_range(ready_min, ready_max));
          ddat_q.push_back(op);
        end
      end
    end
    pend = keep;
  endtask

  // Downstream flits for the cycle that starts now
  task automatic drive_home(longint now);
    s_drsp_valid <= 1'b0;
    s_ddat_valid <= 1'b0;

    if (drsp_credits > 0) begin
      foreach (drsp_q[i]) begin
        Op op = drsp_q[i];
        if (op.rsp_due <= now) begin
          s_drsp_valid <= 1'b1;
          s_drsp_flit  <= drsp_flit(op, op.rsp_kind == 1);
          drsp_credits--;
          drsp_q.delete(i);
          if (op.rsp_kind == 0) begin
            op.run.ready_sent  = 1;
            op.run.ready_cycle = now;
          end else begin
            op.run.done = 1;
            txid_op[op.txid] = null;
            handle_op[op.handle] = null;
            writes_in_flight--;
          end
          break;
        end
      end
    end

    if (ddat_cur != null) begin
      s_ddat_valid <= 1'b1;
      s_ddat_flit  <= ddat_flit(ddat_cur, 1);
      if (ddat_cur.write) begin
        ddat_cur.run.ready_sent  = 1;
        ddat_cur.run.ready_cycle = now;
      end else begin
        ddat_cur.run.delivered = 1;
        ddat_cur.run.snap = ddat_cur.cur;
        ddat_cur.run.snap_err = ddat_cur.err;
        ddat_cur.data_cycle = now;
      end
      ddat_cur = null;
    end else if (ddat_credits >= 2) begin
      foreach (ddat_q[i]) begin
        Op op = ddat_q[i];
        if (op.dat_due <= now) begin
          s_ddat_valid <= 1'b1;
          s_ddat_flit  <= ddat_flit(op, 0);
          ddat_credits -= 2;
          ddat_q.delete(i);
          ddat_cur = op;
          break;
        end
      end
    end
  endtask

  function automatic bit return_credit(ref longint owed[$], ref int held, input longint now);
    if (owed.size() > 0 && owed[0] <= now) begin
      void'(owed.pop_front());
      if (held > 0) held--;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // AXI side: what was taken in the cycle that ends now

  task automatic observe_axi(longint t);
    if (s_io_awvalid && s_io_awready) begin
      Burst b = aw_q.pop_front();
      b_pend[b.id].push_back(b);
      b.accept_cycle = t;
      aw_hold = 0;
      last_progress = cycle;
    end
    if (s_io_arvalid && s_io_arready) begin
      Burst b = ar_q.pop_front();
      r_pend[b.id].push_back(b);
      foreach (b.runs[j]) exp_reads.push_back(b.runs[j]);
      ar_hold = 0;
      last_progress = cycle;
    end
    if (s_io_wvalid && s_io_wready) begin
      Burst b = w_q[0];
      if (!b.err) begin
        Run r = b.runs[b.beat_run[w_beat]];
        if (r.last_beat == w_beat) begin
          r.complete = 1;
          r.complete_cycle = t;
        end
      end
      w_beats++;
      if (measuring) meas_w_beats++;
      w_hold = 0;
      if (w_beat == int'(b.len)) begin
        void'(w_q.pop_front());
        w_beat = 0;
      end else begin
        w_beat++;
      end
      last_progress = cycle;
    end
    if (s_io_bvalid && s_io_bready) check_b(t);
    if (s_io_rvalid && s_io_rready) check_r(t);

    // Accepted read bursts still waiting for RLAST
    if (s_io_arvalid && s_io_arready) reads_waiting++;
    if (s_io_rvalid && s_io_rready && s_io_rlast) reads_waiting--;
    if (reads_waiting > max_reads_waiting) max_reads_waiting = reads_waiting;
    if (s_io_arvalid && s_io_arready && reads_waiting > READS_WAITING)
      fail($sformatf("%0d read bursts accepted and waiting for R, limit %0d", reads_waiting,
                     READS_WAITING));
  endtask

  task automatic check_b(longint t);
    Burst b;
    bit   bad;
    last_progress = cycle;
    if (b_pend[s_io_bid].size() == 0) begin
      fail($sformatf("B for ID %h with no write outstanding", s_io_bid));
      return;
    end
    b   = b_pend[s_io_bid].pop_front();
    bad = b.err;
    foreach (w_q[i]) if (w_q[i] == b) fail($sformatf("B of burst %0d before its data", b.no));
    foreach (b.runs[j]) begin
      Run r = b.runs[j];
      if (!r.done) fail($sformatf("B of burst %0d before IoDone of line %h", b.no, r.line));
      if (r.cancelled || r.done_err) bad = 1;
    end
    if (s_io_bresp != (bad ? RESP_SLVERR : RESP_OKAY))
      fail($sformatf(
           "B of burst %0d (ID %h) resp %0d, expected %0d",
           b.no,
           b.id,
           s_io_bresp,
           bad ? RESP_SLVERR : RESP_OKAY
           ));
    if (bad) n_slverr_b++;
    w_outstanding--;
  endtask

  task automatic check_r(longint t);
    Burst b;
    int   i;
    bit   last;
    last_progress = cycle;
    r_beats++;
    if (measuring) meas_r_beats++;
    if (r_pend[s_io_rid].size() == 0) begin
      fail($sformatf("R beat for ID %h with no read outstanding", s_io_rid));
      return;
    end
    b = r_pend[s_io_rid][0];
    i = b.beats_done;
    last = (i == int'(b.len));
    if (s_io_rlast != last)
      fail($sformatf("RLAST %0b at beat %0d of burst %0d", s_io_rlast, i, b.no));
    if (b.err) begin
      if (s_io_rresp != RESP_SLVERR || s_io_rdata != '0)
        fail($sformatf("beat %0d of bad burst %0d: resp %0d", i, b.no, s_io_rresp));
    end else begin
      Run r = b.runs[b.beat_run[i]];
      logic [47:0] a = b.beat_addr[i];
      if (!r.delivered) begin
        fail($sformatf("R beat %0d of burst %0d before its line %h came back", i, b.no, r.line));
      end else if (r.snap_err) begin
        if (s_io_rresp != RESP_SLVERR || s_io_rdata != '0)
          fail($sformatf("beat %0d of burst %0d from a line with err: resp %0d", i, b.no, s_io_rresp
               ));
      end else begin
        if (s_io_rresp != RESP_OKAY)
          fail($sformatf("beat %0d of burst %0d resp %0d", i, b.no, s_io_rresp));
        for (int k = 0; k < 32; k++) begin
          if (b.beat_lanes[i][k]) begin
            int offs = int'(a[5]) * 32 + k;
            if (s_io_rdata[k*8+:8] !== r.snap[offs*8+:8])
              fail($sformatf(
                   "burst %0d beat %0d lane %0d of line %h: %h, expected %h",
                   b.no,
                   i,
                   k,
                   r.line,
                   s_io_rdata[k*8+:8],
                   r.snap[offs*8+:8]
                   ));
          end
        end
      end
    end
    b.beats_done++;
    if (last) begin
      void'(r_pend[s_io_rid].pop_front());
      r_outstanding--;
    end
  endtask

  // AXI inputs for the cycle that starts now
  task automatic drive_axi(bit force_access);
    // New bursts. In the first cycle after reset one of each is offered at once.
    if (force_access || (w_outstanding < w_out_max && chance(gen_w_pct))) begin
      Burst b = gen_burst(1);
      aw_q.push_back(b);
      w_q.push_back(b);
      foreach (b.runs[j]) begin
        wr_pend[owner_of(b.runs[j].line)].push_back(b.runs[j]);
        all_write_runs.push_back(b.runs[j]);
      end
      w_outstanding++;
      n_bursts_w++;
    end
    if (force_access || (r_outstanding < r_out_max && chance(gen_r_pct))) begin
      ar_q.push_back(gen_burst(0));
      r_outstanding++;
      n_bursts_r++;
    end

    // Address and data channels hold until taken
    if (!aw_hold) begin
      if (aw_q.size() > 0 && (force_access || chance(aw_valid_pct))) begin
        Burst b = aw_q[0];
        s_io_awvalid <= 1'b1;
        s_io_awid <= b.id;
        s_io_awaddr <= b.addr;
        s_io_awlen <= b.len;
        s_io_awsize <= b.size;
        s_io_awburst <= b.burst;
        s_io_awlock <= b.lock;
        aw_hold = 1;
      end else begin
        s_io_awvalid <= 1'b0;
      end
    end
    if (!ar_hold) begin
      if (ar_q.size() > 0 && (force_access || chance(ar_valid_pct))) begin
        Burst b = ar_q[0];
        s_io_arvalid <= 1'b1;
        s_io_arid <= b.id;
        s_io_araddr <= b.addr;
        s_io_arlen <= b.len;
        s_io_arsize <= b.size;
        s_io_arburst <= b.burst;
        s_io_arlock <= b.lock;
        ar_hold = 1;
      end else begin
        s_io_arvalid <= 1'b0;
      end
    end
    if (!w_hold) begin
      if (w_q.size() > 0 && (force_access || chance(w_valid_pct))) begin
        Burst b = w_q[0];
        s_io_wvalid <= 1'b1;
        s_io_wdata  <= b.wdata[w_beat];
        s_io_wstrb  <= b.wstrb[w_beat];
        s_io_wlast  <= (w_beat == int'(b.len));
        w_hold = 1;
      end else begin
        s_io_wvalid <= 1'b0;
      end
    end
    s_io_bready <= chance(bready_pct);
    s_io_rready <= chance(rready_pct);
  endtask

  // ---------------------------------------------------------------------------
  // Cycle process

  always @(posedge clk) begin
    longint t;
    cycle = cycle + 1;
    t = cycle - 1;
    if (cycle > CYCLE_LIMIT) $fatal(1, "cycle watchdog expired");

    if (rst) begin
      if (s_io_awready || s_io_wready || s_io_arready || s_io_bvalid || s_io_rvalid)
        fail("AXI handshake signal high in reset");
      reset_models();
      prev_rst = 1;
      s_io_awvalid  <= 1'b0;
      s_io_wvalid   <= 1'b0;
      s_io_arvalid  <= 1'b0;
      s_io_bready   <= 1'b0;
      s_io_rready   <= 1'b0;
      s_drsp_valid  <= 1'b0;
      s_ddat_valid  <= 1'b0;
      m_req_credit  <= 1'b0;
      m_ursp_credit <= 1'b0;
      m_srsp_credit <= 1'b0;
      m_udat_credit <= 1'b0;
      last_progress = cycle;
    end else begin
      if (measuring) meas_cycles++;

      // Before the first credits the bridge must accept nothing
      if (init_pending && (s_io_awready || s_io_wready || s_io_arready))
        fail("AXI ready before the fabric returned credits");
      if (init_pending && cycle >= init_due) begin
        init_pending = 0;
        for (int k = 0; k < REQ_DEPTH; k++) req_owed.push_back(cycle);
        for (int k = 0; k < URSP_DEPTH; k++) ursp_owed.push_back(cycle);
        for (int k = 0; k < SRSP_DEPTH; k++) srsp_owed.push_back(cycle);
        for (int k = 0; k < UDAT_DEPTH; k++) udat_owed.push_back(cycle);
        req_held  = REQ_DEPTH;
        ursp_held = URSP_DEPTH;
        srsp_held = SRSP_DEPTH;
        udat_held = UDAT_DEPTH;
      end

      // What happened in the cycle that ends now
      if (s_drsp_credit) drsp_credits++;
      if (s_ddat_credit) ddat_credits++;
      observe_axi(t);
      if (m_req_valid) observe_req(t);
      if (m_ursp_valid) observe_ursp(t);
      if (m_udat_valid) observe_udat(t);
      if (m_srsp_valid) observe_srsp(t);
      if (m_req_valid || m_ursp_valid || m_udat_valid || m_srsp_valid) last_progress = cycle;

      // The next cycle
      serve(cycle);
      drive_home(cycle);
      m_req_credit  <= return_credit(req_owed, req_held, cycle);
      m_ursp_credit <= return_credit(ursp_owed, ursp_held, cycle);
      m_srsp_credit <= return_credit(srsp_owed, srsp_held, cycle);
      m_udat_credit <= return_credit(udat_owed, udat_held, cycle);
      drive_axi(prev_rst);
      prev_rst = 0;

      if (cycle - last_progress > STALL_LIMIT && !idle())
        $fatal(1, "no progress for %0d cycles", STALL_LIMIT);
    end
  end

  // ---------------------------------------------------------------------------
  // Phases

  function automatic bit idle();
    return w_outstanding == 0 && r_outstanding == 0 && pend.size() == 0 && drsp_q.size() == 0 &&
        ddat_q.size() == 0 && ddat_cur == null && reads_in_flight == 0 && writes_in_flight == 0;
  endfunction

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic drain(string name);
    int n = 0;
    gen_w_pct = 0;
    gen_r_pct = 0;
    while (!idle()) begin
      @(posedge clk);
      n++;
      if (n > 200000) $fatal(1, "%s: traffic did not drain", name);
    end
    wait_cycles(10);
    if (s_io_bvalid || s_io_rvalid || m_req_valid || m_ursp_valid || m_udat_valid || m_srsp_valid)
      fail($sformatf("%s: the bridge is still sending after the drain", name));
    $display("[%0d] %s: %0d read and %0d write bursts so far", cycle, name, n_bursts_r, n_bursts_w);
  endtask

  task automatic defaults();
    gen_w_pct = 30;
    gen_r_pct = 30;
    w_out_max = 24;
    r_out_max = 24;
    one_write_id = 0;
    random_read_ids = 0;
    hot_pct = 50;
    full_size_pct = 50;
    wrap_pct = 15;
    fixed_pct = 3;
    bad_pct = 2;
    lock_pct = 10;
    long_pct = 5;
    line_pct = 30;
    strb_all_pct = 70;
    strb_none_pct = 3;
    strb_junk_pct = 3;
    unaligned_pct = 20;
    aw_valid_pct = 70;
    w_valid_pct = 80;
    ar_valid_pct = 70;
    bready_pct = 70;
    rready_pct = 70;
    serve_min = 1;
    serve_max = 40;
    wserve_min = 1;
    wserve_max = 40;
    ready_min = 1;
    ready_max = 30;
    done_min = 1;
    done_max = 40;
    credit_delay_max = 3;
    ack_credit_delay = 0;
    rerr_pct = 5;
    ready_err_pct = 5;
    done_err_pct = 2;
  endtask

  task automatic check_memory();
    ldata_t expect_mem[line_t];
    foreach (all_write_runs[i]) begin
      Run r = all_write_runs[i];
      if (r.committed) begin
        ldata_t base = expect_mem.exists(r.line) ? expect_mem[r.line] : init_value(r.line);
        expect_mem[r.line] = r.full ? r.data : merge(base, r.mask, r.data);
      end
    end
    foreach (expect_mem[l]) begin
      if (mem_value(l) !== expect_mem[l])
        fail($sformatf("line %h does not hold its writes in order", l));
    end
  endtask

  task automatic reset_pulse(int n);
    @(posedge clk);
    rst <= 1'b1;
    wait_cycles(n);
    rst <= 1'b0;
  endtask

  initial begin
    s_io_awvalid = 1'b0;
    s_io_wvalid = 1'b0;
    s_io_arvalid = 1'b0;
    s_io_bready = 1'b0;
    s_io_rready = 1'b0;
    s_drsp_valid = 1'b0;
    s_ddat_valid = 1'b0;
    m_req_credit = 1'b0;
    m_ursp_credit = 1'b0;
    m_srsp_credit = 1'b0;
    m_udat_credit = 1'b0;

    rst = 1'b1;
    wait_cycles(5);
    rst <= 1'b0;

    // Plain traffic, no errors
    defaults();
    rerr_pct = 0;
    ready_err_pct = 0;
    done_err_pct = 0;
    fixed_pct = 0;
    bad_pct = 0;
    wait_cycles(20000);
    drain("plain");
    check_memory();

    // Everything random, with errors
    defaults();
    wait_cycles(40000);
    drain("random");
    check_memory();

    // Narrow and wrapping bursts, sparse strobes, many read IDs
    defaults();
    full_size_pct = 10;
    wrap_pct = 50;
    unaligned_pct = 50;
    strb_all_pct = 30;
    strb_junk_pct = 10;
    random_read_ids = 1;
    wait_cycles(30000);
    drain("narrow");
    check_memory();

    // One write ID on a few lines, IoDone in any order
    defaults();
    one_write_id = 1;
    hot_pct = 90;
    line_pct = 50;
    done_min = 1;
    done_max = 150;
    wait_cycles(30000);
    drain("one ID");
    check_memory();

    // Credits come back late, so every channel runs dry
    defaults();
    credit_delay_max = 80;
    wait_cycles(20000);
    drain("slow credits");
    check_memory();

    // CompAck credits come back very late, so read slots wait for them
    defaults();
    gen_w_pct = 0;
    gen_r_pct = 80;
    r_out_max = 40;
    line_pct = 100;
    full_size_pct = 100;
    rready_pct = 100;
    ack_credit_delay = 300;
    wait_cycles(6000);
    drain("slow CompAck credits");

    // Slow home: every slot in use
    defaults();
    gen_w_pct = 60;
    gen_r_pct = 60;
    w_out_max = 48;
    r_out_max = 48;
    long_pct = 0;
    serve_min = 150;
    serve_max = 250;
    wserve_min = 1;
    wserve_max = 5;
    ready_min = 1;
    ready_max = 5;
    done_min = 200;
    done_max = 300;
    max_reads_in_flight = 0;
    max_writes_in_flight = 0;
    wait_cycles(8000);
    drain("slow home");
    check_memory();
    if (max_reads_in_flight != SLOTS)
      fail($sformatf("%0d line reads in flight at most, not %0d", max_reads_in_flight, SLOTS));
    if (max_writes_in_flight != SLOTS)
      fail($sformatf("%0d line writes in flight at most, not %0d", max_writes_in_flight, SLOTS));

    // R held back, so accepted reads pile up to the limit. Each burst is one
    // aligned line, because longer ones fill the read ring before the limit.
    defaults();
    gen_w_pct = 0;
    gen_r_pct = 100;
    r_out_max = 32;
    full_size_pct = 100;
    line_pct = 100;
    long_pct = 0;
    wrap_pct = 0;
    fixed_pct = 0;
    bad_pct = 0;
    unaligned_pct = 0;
    ar_valid_pct = 100;
    rready_pct = 0;
    max_reads_waiting = 0;
    wait_cycles(3000);
    rready_pct = 70;
    drain("R held back");
    if (max_reads_waiting != READS_WAITING)
      fail($sformatf("%0d read bursts waiting at most, not %0d", max_reads_waiting, READS_WAITING));

    // Reset in the middle of traffic, twice, with an access waiting in the
    // first cycle after each reset
    for (int n = 0; n < 2; n++) begin
      defaults();
      wait_cycles(rand_range(3000, 6000));
      reset_pulse(rand_range(1, 4));
      defaults();
      wait_cycles(20000);
      drain("after reset");
      check_memory();
    end

    // Streaming whole lines without backpressure
    defaults();
    gen_w_pct = 100;
    gen_r_pct = 100;
    w_out_max = 32;
    r_out_max = 32;
    hot_pct = 0;
    full_size_pct = 100;
    wrap_pct = 0;
    fixed_pct = 0;
    bad_pct = 0;
    long_pct = 0;
    line_pct = 100;
    unaligned_pct = 0;
    strb_all_pct = 100;
    strb_junk_pct = 0;
    aw_valid_pct = 100;
    w_valid_pct = 100;
    ar_valid_pct = 100;
    bready_pct = 100;
    rready_pct = 100;
    serve_min = 20;
    serve_max = 20;
    wserve_min = 20;
    wserve_max = 20;
    ready_min = 5;
    ready_max = 5;
    done_min = 20;
    done_max = 20;
    credit_delay_max = 0;
    rerr_pct = 0;
    ready_err_pct = 0;
    done_err_pct = 0;
    wait_cycles(1000);
    measuring = 1;
    wait_cycles(5000);
    measuring = 0;
    drain("stream");
    check_memory();
    $display("stream: R %0.3f and W %0.3f beats per cycle over %0d cycles",
             real'(meas_r_beats) / real'(meas_cycles), real'(meas_w_beats) / real'(meas_cycles),
             meas_cycles);

    $display("bursts: %0d read, %0d write, %0d illegal, %0d wrap, %0d narrow, %0d exclusive",
             n_bursts_r, n_bursts_w, n_err_bursts, n_wrap, n_narrow, n_lock);
    $display("wrapping writes that came back to their first half: %0d", n_revisit);
    $display(
        "lines: %0d full and %0d partial writes, %0d cancelled, %0d read errors, %0d IoDone errors",
        n_full_ops, n_part_ops, n_cancel, n_read_err, n_done_err);
    $display("beats: %0d R, %0d W, %0d B with SLVERR", r_beats, w_beats, n_slverr_b);
    if (n_cancel == 0 || n_read_err == 0 || n_done_err == 0 || n_revisit == 0)
      fail("an error case or a revisiting wrap was never exercised");

    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
