`include "hyl_defs.vh"

// Four memory handlers on one AXI memory port, with behavioural buffers,
// tracker-like drivers and a reordering AXI memory
module tb_mem_handler;

  localparam int SL = 4;
  localparam int ENTRIES = 32;
  localparam int WBN = 8;
  localparam int PEND = 24;
  localparam int MAX_READS = 28;
  localparam int SLOTS = 48;
  localparam int WB_SLOT = 40;
  localparam int LW = `HYL_LINE_W;
  localparam int DW = `HYL_MEM_DATA_W;
  localparam int HOT = 16;
  localparam longint CYCLE_LIMIT = 400000;
  localparam int STALL_LIMIT = 6000;
  localparam int STREAM_LAT = 100;

  typedef logic [LW-1:0] line_t;
  typedef logic [DW-1:0] data_t;

  logic   clk = 1'b0;
  logic   rst = 1'b1;
  longint cycle = 0;

  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Design under test

  logic [SL-1:0] rd_valid;
  logic [4:0] rd_entry[SL];
  line_t rd_line[SL];
  wire [SL-1:0] rd_ready;
  logic [SL-1:0] rd_done_valid;
  logic [4:0] rd_done_entry[SL];
  logic [SL-1:0] rd_done_err;

  wire [SL-1:0] wb_alloc_ready;
  wire [2:0] wb_alloc_index[SL];
  logic [SL-1:0] wb_alloc_valid;
  logic [SL-1:0] wb_send_valid;
  logic [2:0] wb_send_index[SL];
  line_t wb_send_line[SL];
  logic [SL-1:0] wb_cancel_valid;
  logic [2:0] wb_cancel_index[SL];
  wire [SL-1:0] wb_idle;
  wire [SL-1:0] wr_err_event;
  logic [SL-1:0] fence_start;
  wire [SL-1:0] fence_done;

  wire [SL-1:0] buf_wr_valid;
  logic [SL-1:0] buf_wr_ready;
  wire [5:0] buf_wr_slot[SL];
  wire [DW-1:0] buf_wr_data[SL];
  wire [SL-1:0] buf_wr_err;
  wire [SL-1:0] buf_rd_valid;
  logic [SL-1:0] buf_rd_ready;
  wire [5:0] buf_rd_slot[SL];
  logic [SL-1:0] buf_rd_data_valid;
  data_t buf_rd_data[SL];

  wire [SL-1:0] p_rd_valid;
  wire [SL-1:0] p_rd_ready;
  wire [SL*5-1:0] p_rd_id;
  wire [SL*LW-1:0] p_rd_line;
  wire [SL-1:0] p_rdata_valid;
  wire [SL-1:0] p_rdata_ready;
  wire [SL*5-1:0] p_rdata_id;
  wire [SL*DW-1:0] p_rdata;
  wire [SL-1:0] p_rdata_err;
  wire [SL-1:0] p_wr_valid;
  wire [SL-1:0] p_wr_ready;
  wire [SL*5-1:0] p_wr_id;
  wire [SL*LW-1:0] p_wr_line;
  wire [SL*DW-1:0] p_wr_data;
  wire [SL-1:0] p_wresp_valid;
  wire [SL*5-1:0] p_wresp_id;
  wire [SL-1:0] p_wresp_err;

  genvar g;
  generate
    for (g = 0; g < SL; g = g + 1) begin : g_slice
      hyl_mem_handler u_mem_handler (
          .clk              (clk),
          .rst              (rst),
          .rd_valid         (rd_valid[g]),
          .rd_ready         (rd_ready[g]),
          .rd_entry         (rd_entry[g]),
          .rd_line          (rd_line[g]),
          .rd_done_valid    (rd_done_valid[g]),
          .wb_alloc_ready   (wb_alloc_ready[g]),
          .wb_alloc_index   (wb_alloc_index[g]),
          .wb_alloc_valid   (wb_alloc_valid[g]),
          .wb_send_valid    (wb_send_valid[g]),
          .wb_send_index    (wb_send_index[g]),
          .wb_send_line     (wb_send_line[g]),
          .wb_cancel_valid  (wb_cancel_valid[g]),
          .wb_cancel_index  (wb_cancel_index[g]),
          .wb_idle          (wb_idle[g]),
          .wr_err_event     (wr_err_event[g]),
          .fence_start      (fence_start[g]),
          .fence_done       (fence_done[g]),
          .buf_wr_valid     (buf_wr_valid[g]),
          .buf_wr_ready     (buf_wr_ready[g]),
          .buf_wr_slot      (buf_wr_slot[g]),
          .buf_wr_data      (buf_wr_data[g]),
          .buf_wr_err       (buf_wr_err[g]),
          .buf_rd_valid     (buf_rd_valid[g]),
          .buf_rd_ready     (buf_rd_ready[g]),
          .buf_rd_slot      (buf_rd_slot[g]),
          .buf_rd_data_valid(buf_rd_data_valid[g]),
          .buf_rd_data      (buf_rd_data[g]),
          .m_mem_rd_valid   (p_rd_valid[g]),
          .m_mem_rd_ready   (p_rd_ready[g]),
          .m_mem_rd_id      (p_rd_id[g*5+:5]),
          .m_mem_rd_line    (p_rd_line[g*LW+:LW]),
          .s_mem_rdata_valid(p_rdata_valid[g]),
          .s_mem_rdata_ready(p_rdata_ready[g]),
          .s_mem_rdata_id   (p_rdata_id[g*5+:5]),
          .s_mem_rdata      (p_rdata[g*DW+:DW]),
          .s_mem_rdata_err  (p_rdata_err[g]),
          .m_mem_wr_valid   (p_wr_valid[g]),
          .m_mem_wr_ready   (p_wr_ready[g]),
          .m_mem_wr_id      (p_wr_id[g*5+:5]),
          .m_mem_wr_line    (p_wr_line[g*LW+:LW]),
          .m_mem_wr_data    (p_wr_data[g*DW+:DW]),
          .s_mem_wresp_valid(p_wresp_valid[g]),
          .s_mem_wresp_id   (p_wresp_id[g*5+:5]),
          .s_mem_wresp_err  (p_wresp_err[g])
      );

      // Completion register of the data buffer
      always @(posedge clk) begin
        rd_done_valid[g] <= !rst && buf_wr_valid[g] && buf_wr_ready[g];
        rd_done_entry[g] <= buf_wr_slot[g][4:0];
        rd_done_err[g]   <= buf_wr_err[g];
      end
    end
  endgenerate

  wire m_mem_awvalid;
  logic m_mem_awready;
  wire [6:0] m_mem_awid;
  wire [47:0] m_mem_awaddr;
  wire [7:0] m_mem_awlen;
  wire [2:0] m_mem_awsize;
  wire [1:0] m_mem_awburst;
  wire [3:0] m_mem_awcache;
  wire [2:0] m_mem_awprot;
  wire m_mem_wvalid;
  logic m_mem_wready;
  wire [DW-1:0] m_mem_wdata;
  wire [DW/8-1:0] m_mem_wstrb;
  wire m_mem_wlast;
  logic m_mem_bvalid;
  wire m_mem_bready;
  logic [6:0] m_mem_bid;
  logic [1:0] m_mem_bresp;
  wire m_mem_arvalid;
  logic m_mem_arready;
  wire [6:0] m_mem_arid;
  wire [47:0] m_mem_araddr;
  wire [7:0] m_mem_arlen;
  wire [2:0] m_mem_arsize;
  wire [1:0] m_mem_arburst;
  wire [3:0] m_mem_arcache;
  wire [2:0] m_mem_arprot;
  logic m_mem_rvalid;
  wire m_mem_rready;
  logic [6:0] m_mem_rid;
  data_t m_mem_rdata;
  logic [1:0] m_mem_rresp;
  logic m_mem_rlast;

  hyl_axi_mem_port u_mem_port (
      .clk                (clk),
      .rst                (rst),
      .s_slice_rd_valid   (p_rd_valid),
      .s_slice_rd_ready   (p_rd_ready),
      .s_slice_rd_id      (p_rd_id),
      .s_slice_rd_line    (p_rd_line),
      .m_slice_rdata_valid(p_rdata_valid),
      .m_slice_rdata_ready(p_rdata_ready),
      .m_slice_rdata_id   (p_rdata_id),
      .m_slice_rdata      (p_rdata),
      .m_slice_rdata_err  (p_rdata_err),
      .s_slice_wr_valid   (p_wr_valid),
      .s_slice_wr_ready   (p_wr_ready),
      .s_slice_wr_id      (p_wr_id),
      .s_slice_wr_line    (p_wr_line),
      .s_slice_wr_data    (p_wr_data),
      .m_slice_wresp_valid(p_wresp_valid),
      .m_slice_wresp_id   (p_wresp_id),
      .m_slice_wresp_err  (p_wresp_err),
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

  // ---------------------------------------------------------------------------
  // Traffic knobs, set per phase

  int rd_pct = 0;
  int alloc_pct = 0;
  int cancel_pct = 0;
  int send_delay_max = 4;
  int hot_pct = 70;
  int buf_ready_pct = 100;
  int ar_ready_pct = 100;
  int aw_ready_pct = 100;
  int w_ready_pct = 100;
  int rlat_min = 1;
  int rlat_max = 1;
  int blat_min = 1;
  int blat_max = 1;
  int rerr_pct = 0;
  int werr_pct = 0;
  int fence_pct = 0;
  bit in_order = 0;

  // ---------------------------------------------------------------------------
  // Reference state

  // Golden memory as the slices see it, updated when a write is sent
  data_t golden[line_t];
  bit uncertain[line_t];
  int last_seq[line_t];
  int seq_counter = 0;
  longint fresh_counter = 0;

  // Memory contents
  data_t mem[line_t];

  // Reads per slice and entry
  bit rd_busy[SL][ENTRIES];
  line_t rd_busy_line[SL][ENTRIES];
  data_t rd_expect[SL][ENTRIES];
  bit rd_known[SL][ENTRIES];
  bit rd_returned[SL][ENTRIES];
  data_t rd_data_sent[SL][ENTRIES];
  bit rd_err_sent[SL][ENTRIES];
  bit rd_written[SL][ENTRIES];
  int rd_out_count[SL];
  bit rd_staged[SL];
  bit rd_cause_seen[SL];
  line_t rd_staged_line[SL];
  bit rd_offer_held[SL];
  int rd_out_max[SL];
  int rd_wait[SL];
  longint rd_done_total[SL];
  int rd_done_due[SL];

  // Writeback entries per slice: 0 free, 1 reserved, 2 sent
  int wb_state[SL][WBN];
  int wb_delay[SL][WBN];
  line_t wb_line[SL][WBN];
  int wb_order[SL][$];
  int reserved_count[SL];
  int sent_count[SL];
  bit pend_busy[SL][PEND];
  line_t pend_line[SL][PEND];
  int pend_count[SL];
  int pend_max[SL];
  int wr_err_expected[SL];
  int wr_err_seen[SL];
  longint wr_done_total[SL];

  // Fence per slice and the writes it still waits for
  bit fence_active[SL];
  bit fence_wb[SL][WBN];
  bit fence_pend[SL][PEND];
  bit fence_waited[SL];
  int fences_started[SL];
  int fences_done[SL];
  int fences_waited[SL];
  int fence_handovers[SL];

  // Buffer contents per slice
  bit buf_rd_refused[SL];
  logic [5:0] buf_rd_refused_slot[SL];
  data_t buf_data[SL][SLOTS];
  bit buf_err[SL][SLOTS];

  // Memory side
  typedef struct packed {
    logic [6:0] id;
    line_t line;
    longint ready;
  } rd_req_t;
  typedef struct packed {
    logic [6:0] id;
    line_t line;
  } aw_t;
  typedef struct packed {
    logic [6:0] id;
    line_t line;
    data_t data;
    int seq;
    longint ready;
  } wr_req_t;
  typedef struct packed {
    logic [1:0] slice;
    line_t line;
    data_t data;
    int seq;
  } sent_t;

  rd_req_t rd_list[$];
  aw_t aw_q[$];
  data_t w_q[$];
  wr_req_t b_list[$];
  sent_t sent_q[$];
  int mem_wr_open[line_t];
  int b_err_pending[$];

  // Measurement
  bit measuring = 0;
  longint meas_cycles = 0;
  longint meas_ar = 0;
  longint meas_w = 0;
  longint meas_r = 0;
  int errors = 0;
  int rst_cycles = 0;
  bit first_after_reset = 0;
  bit prev_rst = 1;

  // ---------------------------------------------------------------------------
  // Helpers

  function automatic data_t rand_data();
    data_t d;
    for (int k = 0; k < DW / 32; k++) d[k*32+:32] = $urandom;
    return d;
  endfunction

  function automatic data_t init_value(line_t line);
    data_t d;
    for (int k = 0; k < DW / 64; k++) d[k*64+:64] = {22'h2aaaaa, line} ^ (64'(k) << 50);
    return d;
  endfunction

  function automatic data_t mem_value(line_t line);
    return mem.exists(line) ? mem[line] : init_value(line);
  endfunction

  // The pending list keeps line bits [38:0] folded onto 16 bits, bit i onto bit i mod 16
  function automatic logic [15:0] line_key(line_t line);
    return line[15:0] ^ line[31:16] ^ {9'd0, line[38:32]};
  endfunction

  // Hot lines come in pairs that differ in bits 31 and 15 and so share a key
  function automatic line_t hot_line(int s, int k);
    line_t l;
    l = {2'(s), 8'h00, 1'(k >> 3), 15'h0000, 1'(k >> 3), 15'h1000 + 15'(k & 7)};
    return l;
  endfunction

  function automatic line_t fresh_line(int s);
    line_t l;
    fresh_counter++;
    l = {2'(s), 1'b1, 7'h00, fresh_counter[31:0]};
    return l;
  endfunction

  function automatic bit chance(int pct);
    return ($urandom % 100) < pct;
  endfunction

  function automatic int rand_range(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic bit line_written(int s, line_t line);
    for (int i = 0; i < WBN; i++) if (wb_state[s][i] == 2 && wb_line[s][i] == line) return 1;
    for (int p = 0; p < PEND; p++) if (pend_busy[s][p] && pend_line[s][p] == line) return 1;
    return 0;
  endfunction

  // The pending list compares keys, so a write of another line with the same key may delay a read
  function automatic bit line_near_write(int s, line_t line);
    if (line_written(s, line)) return 1;
    for (int p = 0; p < PEND; p++)
    if (pend_busy[s][p] && line_key(pend_line[s][p]) == line_key(line)) return 1;
    return 0;
  endfunction

  function automatic bit fence_marked(int s);
    for (int i = 0; i < WBN; i++) if (fence_wb[s][i]) return 1;
    for (int p = 0; p < PEND; p++) if (fence_pend[s][p]) return 1;
    return 0;
  endfunction

  function automatic bit line_read(int s, line_t line);
    for (int e = 0; e < ENTRIES; e++) if (rd_busy[s][e] && rd_busy_line[s][e] == line) return 1;
    return rd_valid[s] && rd_line[s] == line;
  endfunction

  task automatic fail(string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  // ---------------------------------------------------------------------------
  // Reset of the models. Writes in flight may or may not reach memory.

  task automatic reset_models();
    foreach (sent_q[i]) uncertain[sent_q[i].line] = 1;
    foreach (b_list[i]) begin
      if (chance(50)) mem[b_list[i].line] = b_list[i].data;
      uncertain[b_list[i].line] = 1;
    end
    sent_q.delete();
    b_list.delete();
    aw_q.delete();
    w_q.delete();
    rd_list.delete();
    mem_wr_open.delete();
    for (int s = 0; s < SL; s++) begin
      for (int e = 0; e < ENTRIES; e++) begin
        rd_busy[s][e] = 0;
        rd_returned[s][e] = 0;
      end
      for (int i = 0; i < WBN; i++) wb_state[s][i] = 0;
      for (int p = 0; p < PEND; p++) pend_busy[s][p] = 0;
      wb_order[s].delete();
      rd_out_count[s] = 0;
      rd_done_due[s] = -1;
      rd_staged[s] = 0;
      rd_cause_seen[s] = 0;
      rd_offer_held[s] = 0;
      reserved_count[s] = 0;
      sent_count[s] = 0;
      pend_count[s] = 0;
      rd_wait[s] = 0;
      buf_rd_refused[s] = 0;
      wr_err_expected[s] = 0;
      wr_err_seen[s] = 0;
      fence_active[s] = 0;
      for (int i = 0; i < WBN; i++) fence_wb[s][i] = 0;
      for (int p = 0; p < PEND; p++) fence_pend[s][p] = 0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Slice side: checks of what the handlers did in the cycle that ends now

  task automatic observe_slice(int s);
    int e;
    int p;
    int idx;
    line_t check_line;
    bit fence_due;
    int written_now;

    // Fence done in the first cycle after its start with no marked write left
    fence_due = fence_active[s] && !fence_marked(s);
    if (fence_done[s] !== fence_due)
      fail($sformatf("slice %0d fence_done %0b, expected %0b", s, fence_done[s], fence_due));
    if (fence_due) begin
      fence_active[s] = 0;
      fences_done[s]++;
      if (fence_waited[s]) fences_waited[s]++;
    end

    // Idle flag, against the state before this edge
    if (wb_idle[s] !== (reserved_count[s] == 0 && sent_count[s] == 0))
      fail($sformatf(
           "slice %0d wb_idle %0b with %0d reserved and %0d sent",
           s,
           wb_idle[s],
           reserved_count[s],
           sent_count[s]
           ));

    // Read offered to the port, checked against the writes when first offered
    if (p_rd_valid[s] && !rd_offer_held[s]) begin
      if (line_written(s, p_rd_line[s*LW+:LW]))
        fail($sformatf(
             "slice %0d read of %h offered while a write is pending", s, p_rd_line[s*LW+:LW]));
      if (wb_send_valid[s] && wb_send_line[s] == p_rd_line[s*LW+:LW])
        fail($sformatf("slice %0d read of %h offered beside its write", s, p_rd_line[s*LW+:LW]));
      e = p_rd_id[s*5+:5];
      rd_expect[s][e] = golden.exists(rd_staged_line[s]) ? golden[rd_staged_line[s]] :
          init_value(rd_staged_line[s]);
      rd_known[s][e] = !uncertain.exists(rd_staged_line[s]);
    end
    rd_offer_held[s] = p_rd_valid[s] && !p_rd_ready[s];

    // A staged read may be held back only by a write of its line, or for one
    // cycle by a send of any line. The handler decides on the offer one cycle
    // ahead, so the cause is the one it saw then.
    if (rd_staged[s] && !p_rd_valid[s] && !rd_cause_seen[s])
      fail($sformatf("slice %0d held read of %h without cause", s, rd_staged_line[s]));
    check_line = rd_staged[s] ? rd_staged_line[s] : rd_line[s];
    rd_cause_seen[s] = line_near_write(s, check_line) || wb_send_valid[s];

    // Read limit: the handler must refuse only while a read is staged or at the limit
    if (rd_valid[s] && !rd_ready[s] && rd_out_count[s] < MAX_READS && !rd_staged[s])
      fail($sformatf("slice %0d refused a read without cause", s));
    if (p_rd_valid[s] && p_rd_ready[s]) rd_staged[s] = 0;

    // Read accepted from the tracker
    if (rd_valid[s] && rd_ready[s]) begin
      e = rd_entry[s];
      if (rd_busy[s][e]) fail($sformatf("slice %0d entry %0d read twice", s, e));
      rd_staged[s] = 1;
      rd_staged_line[s] = rd_line[s];
      rd_busy[s][e] = 1;
      rd_busy_line[s][e] = rd_line[s];
      rd_returned[s][e] = 0;
      rd_written[s][e] = 0;
      rd_out_count[s]++;
      if (rd_out_count[s] > rd_out_max[s]) rd_out_max[s] = rd_out_count[s];
      if (rd_out_count[s] > MAX_READS)
        fail($sformatf("slice %0d has %0d reads out", s, rd_out_count[s]));
    end


    // Read data into the buffer
    written_now = -1;
    if (buf_wr_valid[s] && buf_wr_ready[s]) begin
      e = buf_wr_slot[s];
      written_now = e;
      if (e >= ENTRIES) fail($sformatf("slice %0d memory data to slot %0d", s, e));
      else if (!rd_busy[s][e] || !rd_returned[s][e])
        fail($sformatf("slice %0d unexpected data for entry %0d", s, e));
      else begin
        if (buf_wr_data[s] !== rd_data_sent[s][e])
          fail($sformatf("slice %0d entry %0d data differs from R", s, e));
        if (buf_wr_err[s] !== rd_err_sent[s][e])
          fail($sformatf("slice %0d entry %0d error flag differs from R", s, e));
        rd_written[s][e] = 1;
      end
      buf_data[s][e] = buf_wr_data[s];
      buf_err[s][e]  = buf_wr_err[s];
    end

    // Read done, in the cycle after its data is written
    if (rd_done_due[s] >= 0 && !rd_done_valid[s])
      fail($sformatf("slice %0d no done for entry %0d after its data", s, rd_done_due[s]));
    if (rd_done_valid[s]) begin
      e = rd_done_entry[s];
      if (e != rd_done_due[s])
        fail($sformatf("slice %0d done for entry %0d, data was for %0d", s, e, rd_done_due[s]));
      if (!rd_busy[s][e] || !rd_written[s][e])
        fail($sformatf("slice %0d done for entry %0d without data", s, e));
      else begin
        if (rd_done_err[s] !== rd_err_sent[s][e])
          fail($sformatf("slice %0d entry %0d done error flag", s, e));
        if (!rd_err_sent[s][e] && rd_known[s][e] && buf_data[s][e] !== rd_expect[s][e])
          fail($sformatf("slice %0d entry %0d line %h read stale data", s, e, rd_busy_line[s][e]));
        rd_busy[s][e] = 0;
        rd_out_count[s]--;
        rd_done_total[s]++;
      end
    end
    rd_done_due[s] = written_now;

    // Writeback allocation, send and cancel
    if (wb_alloc_valid[s] && wb_alloc_ready[s]) begin
      idx = wb_alloc_index[s];
      if (wb_state[s][idx] != 0) fail($sformatf("slice %0d allocated busy writeback %0d", s, idx));
      wb_state[s][idx] = 1;
      wb_delay[s][idx] = rand_range(0, send_delay_max);
      reserved_count[s]++;
      buf_data[s][WB_SLOT+idx] = rand_data();
    end
    if (wb_send_valid[s]) begin
      idx = wb_send_index[s];
      wb_state[s][idx] = 2;
      wb_line[s][idx] = wb_send_line[s];
      wb_order[s].push_back(idx);
      reserved_count[s]--;
      sent_count[s]++;
      seq_counter++;
      golden[wb_send_line[s]]   = buf_data[s][WB_SLOT+idx];
      last_seq[wb_send_line[s]] = seq_counter;
      if (uncertain.exists(wb_send_line[s])) uncertain.delete(wb_send_line[s]);
      sent_q.push_back('{slice: 2'(s), line: wb_send_line[s], data: buf_data[s][WB_SLOT+idx],
                       seq: seq_counter});
    end
    if (wb_cancel_valid[s]) begin
      wb_state[s][wb_cancel_index[s]] = 0;
      reserved_count[s]--;
    end

    // Buffer read for a write. A refused read is repeated for the same slot,
    // which by then may belong to nothing.
    if (buf_rd_refused[s] && (!buf_rd_valid[s] || buf_rd_slot[s] != buf_rd_refused_slot[s]))
      fail($sformatf("slice %0d dropped a refused buffer read", s));
    if (buf_rd_valid[s]) begin
      idx = int'(buf_rd_slot[s]) - WB_SLOT;
      if (idx < 0 || idx >= WBN || (wb_state[s][idx] != 2 && !buf_rd_refused[s]))
        fail($sformatf("slice %0d buffer read of slot %0d", s, buf_rd_slot[s]));
    end
    buf_rd_refused[s] = buf_rd_valid[s] && !buf_rd_ready[s];
    buf_rd_refused_slot[s] = buf_rd_slot[s];

    // Write taken by the port: in send order, one write per line at a time
    if (p_wr_valid[s] && p_wr_ready[s]) begin
      p = p_wr_id[s*5+:5];
      if (wb_order[s].size() == 0) fail($sformatf("slice %0d wrote with nothing sent", s));
      else begin
        idx = wb_order[s].pop_front();
        if (p_wr_line[s*LW+:LW] !== wb_line[s][idx])
          fail($sformatf("slice %0d write out of send order", s));
        if (p_wr_data[s*DW+:DW] !== buf_data[s][WB_SLOT+idx])
          fail($sformatf("slice %0d write data differs", s));
        wb_state[s][idx] = 0;
        if (fence_wb[s][idx] && p < PEND) begin
          fence_wb[s][idx] = 0;
          fence_pend[s][p] = 1;
          fence_handovers[s]++;
        end
      end
      if (p >= PEND || pend_busy[s][p]) fail($sformatf("slice %0d bad pending index %0d", s, p));
      else begin
        for (int q = 0; q < PEND; q++)
        if (pend_busy[s][q] && pend_line[s][q] == p_wr_line[s*LW+:LW])
          fail($sformatf(
               "slice %0d second write of %h before the first's response", s, pend_line[s][q]));
        pend_busy[s][p] = 1;
        pend_line[s][p] = p_wr_line[s*LW+:LW];
        pend_count[s]++;
        if (pend_count[s] > pend_max[s]) pend_max[s] = pend_count[s];
      end
    end

    // Write response back at the handler
    if (p_wresp_valid[s]) begin
      p = p_wresp_id[s*5+:5];
      if (p >= PEND || !pend_busy[s][p])
        fail($sformatf("slice %0d response for idle index %0d", s, p));
      else begin
        pend_busy[s][p] = 0;
        if (fence_pend[s][p]) fence_waited[s] = 1;
        fence_pend[s][p] = 0;
        pend_count[s]--;
        sent_count[s]--;
        wr_done_total[s]++;
      end
    end
    if (wr_err_event[s]) wr_err_seen[s]++;

    // A start marks what is sent or pending after this cycle
    if (fence_start[s]) begin
      fence_active[s] = 1;
      fence_waited[s] = 0;
      fences_started[s]++;
      for (int i = 0; i < WBN; i++) fence_wb[s][i] = wb_state[s][i] == 2;
      for (int q = 0; q < PEND; q++) fence_pend[s][q] = pend_busy[s][q];
    end

  endtask

  // ---------------------------------------------------------------------------
  // Slice side: the next inputs

  task automatic drive_slice(int s, bit quiet);
    int e;
    int idx;
    int candidate;
    line_t l;
    bit sent;

    // Reads: hold a request until it is taken
    if (!rd_valid[s] || rd_ready[s]) begin
      rd_valid[s] <= 1'b0;
      rd_wait[s] = 0;
      if (!quiet && chance(rd_pct)) begin
        candidate = -1;
        for (int k = 0; k < ENTRIES; k++) begin
          e = (k + int'($urandom % ENTRIES)) % ENTRIES;
          if (!rd_busy[s][e] && !(rd_valid[s] && rd_ready[s] && rd_entry[s] == e)) begin
            candidate = e;
            break;
          end
        end
        if (candidate >= 0) begin
          rd_valid[s] <= 1'b1;
          rd_entry[s] <= 5'(candidate);
          rd_line[s]  <= chance(hot_pct) ? hot_line(s, int'($urandom % HOT)) : fresh_line(s);
        end
      end
    end else begin
      rd_wait[s]++;
      if (rd_wait[s] > STALL_LIMIT)
        fail($sformatf("slice %0d read held for %0d cycles", s, rd_wait[s]));
    end

    // Allocation: the index is taken when valid meets ready
    wb_alloc_valid[s]  <= !quiet && chance(alloc_pct);

    // One fence at a time, as the walker starts them
    fence_start[s]     <= !quiet && !fence_active[s] && chance(fence_pct);

    // One send or cancel per cycle among reserved entries whose delay is over
    wb_send_valid[s]   <= 1'b0;
    wb_cancel_valid[s] <= 1'b0;
    sent = 0;
    for (int i = 0; i < WBN; i++) begin
      if (wb_state[s][i] == 1) begin
        if (wb_delay[s][i] > 0) wb_delay[s][i]--;
        else if (!sent) begin
          sent = 1;
          if (chance(cancel_pct)) begin
            wb_cancel_valid[s] <= 1'b1;
            wb_cancel_index[s] <= 3'(i);
            wb_delay[s][i] = 1000000;
          end else begin
            l = chance(hot_pct) ? hot_line(s, int'($urandom % HOT)) : fresh_line(s);
            // The tracker never writes a line it is reading, so neither do we
            if (line_read(s, l)) l = fresh_line(s);
            wb_send_valid[s] <= 1'b1;
            wb_send_index[s] <= 3'(i);
            wb_send_line[s]  <= l;
            wb_delay[s][i] = 1000000;
          end
        end
      end
    end

    // Buffer ports
    buf_wr_ready[s] <= chance(buf_ready_pct);
    buf_rd_ready[s] <= chance(buf_ready_pct);
    if (buf_rd_valid[s] && buf_rd_ready[s]) begin
      buf_rd_data_valid[s] <= 1'b1;
      buf_rd_data[s] <= buf_data[s][buf_rd_slot[s]];
    end else begin
      buf_rd_data_valid[s] <= 1'b0;
      buf_rd_data[s] <= rand_data();
    end
  endtask

  // ---------------------------------------------------------------------------
  // AXI memory

  task automatic observe_memory();
    aw_t aw;
    wr_req_t w;
    int found;
    line_t l;
    int s;

    if (m_mem_arvalid && m_mem_arready) begin
      l = m_mem_araddr[47:6];
      s = m_mem_arid[6:5];
      if (m_mem_araddr[5:0] != 0 || m_mem_arlen != 0 || m_mem_arsize != 3'd6 || m_mem_arburst != 2'b01 ||
          m_mem_arcache != 4'b0011 || m_mem_arprot != 3'b000)
        fail("AR attributes");
      if (l[LW-1-:2] != 2'(s)) fail($sformatf("AR for line %h carries slice %0d", l, s));
      if (!rd_busy[s][m_mem_arid[4:0]] || rd_busy_line[s][m_mem_arid[4:0]] != l)
        fail($sformatf("AR id %h line %h not outstanding", m_mem_arid, l));
      if (mem_wr_open.exists(l)) fail($sformatf("AR for line %h overtakes an open write", l));
      rd_list.push_back('{id: m_mem_arid, line: l, ready: cycle + rand_range(rlat_min, rlat_max)
                        });
      if (measuring) meas_ar++;
    end

    if (m_mem_awvalid && m_mem_awready) begin
      l = m_mem_awaddr[47:6];
      if (m_mem_awaddr[5:0] != 0 || m_mem_awlen != 0 || m_mem_awsize != 3'd6 || m_mem_awburst != 2'b01 ||
          m_mem_awcache != 4'b0011 || m_mem_awprot != 3'b000)
        fail("AW attributes");
      if (mem_wr_open.exists(l)) fail($sformatf("AW for line %h while a write to it is open", l));
      mem_wr_open[l] = 1;
      aw_q.push_back('{id: m_mem_awid, line: l});
    end

    if (m_mem_wvalid && m_mem_wready) begin
      if (m_mem_wstrb != {(DW / 8) {1'b1}} || !m_mem_wlast) fail("W attributes");
      w_q.push_back(m_mem_wdata);
      if (measuring) meas_w++;
    end

    // Pair addresses and data in order, check against what was sent
    while (aw_q.size() > 0 && w_q.size() > 0) begin
      aw = aw_q.pop_front();
      w.id = aw.id;
      w.line = aw.line;
      w.data = w_q.pop_front();
      w.ready = cycle + rand_range(blat_min, blat_max);
      found = -1;
      foreach (sent_q[i]) begin
        if (found < 0 && sent_q[i].slice == aw.id[6:5] && sent_q[i].line == aw.line) found = i;
      end
      if (found < 0) begin
        fail($sformatf("write of %h that no slice sent", aw.line));
        w.seq = 0;
      end else begin
        if (sent_q[found].data !== w.data) fail($sformatf("write data of %h differs", aw.line));
        w.seq = sent_q[found].seq;
        sent_q.delete(found);
      end
      b_list.push_back(w);
    end

    if (m_mem_rvalid && m_mem_rready) begin
      s = m_mem_rid[6:5];
      rd_data_sent[s][m_mem_rid[4:0]] = m_mem_rdata;
      rd_err_sent[s][m_mem_rid[4:0]] = m_mem_rresp[1];
      rd_returned[s][m_mem_rid[4:0]] = 1;
      if (measuring) meas_r++;
    end

    if (m_mem_bvalid && m_mem_bready) begin
      s = m_mem_bid[6:5];
      if (m_mem_bresp[1]) wr_err_expected[s]++;
    end
  endtask

  task automatic drive_memory();
    int pick;
    wr_req_t w;
    rd_req_t r;

    m_mem_arready <= chance(ar_ready_pct);
    m_mem_awready <= chance(aw_ready_pct);
    m_mem_wready  <= chance(w_ready_pct);

    // Read data, any ready request, held until taken
    if (!m_mem_rvalid || m_mem_rready) begin
      m_mem_rvalid <= 1'b0;
      pick = -1;
      foreach (rd_list[i]) begin
        if (rd_list[i].ready <= cycle && (pick < 0 || (!in_order && chance(30)))) pick = i;
        if (in_order && pick >= 0) break;
      end
      if (pick >= 0) begin
        r = rd_list[pick];
        rd_list.delete(pick);
        m_mem_rvalid <= 1'b1;
        m_mem_rid <= r.id;
        m_mem_rlast <= 1'b1;
        if (chance(rerr_pct)) begin
          m_mem_rresp <= chance(50) ? 2'b10 : 2'b11;
          m_mem_rdata <= rand_data();
        end else begin
          m_mem_rresp <= 2'b00;
          m_mem_rdata <= mem_value(r.line);
        end
      end
    end

    // Write responses; the write lands in memory when its response leaves
    if (!m_mem_bvalid || m_mem_bready) begin
      m_mem_bvalid <= 1'b0;
      pick = -1;
      foreach (b_list[i]) begin
        if (b_list[i].ready <= cycle && (pick < 0 || (!in_order && chance(30)))) pick = i;
        if (in_order && pick >= 0) break;
      end
      if (pick >= 0) begin
        w = b_list[pick];
        b_list.delete(pick);
        mem_wr_open.delete(w.line);
        m_mem_bvalid <= 1'b1;
        m_mem_bid <= w.id;
        if (chance(werr_pct)) begin
          m_mem_bresp <= 2'b10;
          if (last_seq.exists(w.line) && last_seq[w.line] == w.seq) uncertain[w.line] = 1;
        end else begin
          m_mem_bresp <= 2'b00;
          mem[w.line] = w.data;
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Cycle process

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) $fatal(1, "cycle watchdog expired");

    if (rst) begin
      rst_cycles++;
      if (m_mem_arvalid || m_mem_awvalid || m_mem_wvalid || m_mem_rready || m_mem_bready)
        fail("AXI handshake signal high in reset");
      reset_models();
      m_mem_rvalid  <= 1'b0;
      m_mem_bvalid  <= 1'b0;
      m_mem_arready <= 1'b1;
      m_mem_awready <= 1'b1;
      m_mem_wready  <= 1'b1;
      // A read and an allocation wait through reset, so both meet the first
      // cycle after it
      for (int s = 0; s < SL; s++) begin
        rd_valid[s] <= 1'b1;
        rd_entry[s] <= 5'(s);
        rd_line[s] <= fresh_line(s);
        wb_alloc_valid[s] <= 1'b1;
        wb_send_valid[s] <= 1'b0;
        wb_cancel_valid[s] <= 1'b0;
        fence_start[s] <= 1'b0;
        buf_wr_ready[s] <= 1'b1;
        buf_rd_ready[s] <= 1'b1;
        buf_rd_data_valid[s] <= 1'b0;
      end
      prev_rst <= 1'b1;
    end else begin
      if (prev_rst) begin
        for (int s = 0; s < SL; s++) begin
          if (!rd_ready[s] || !wb_alloc_ready[s])
            fail($sformatf("slice %0d not ready after reset", s));
        end
        first_after_reset <= 1'b1;
      end
      prev_rst <= 1'b0;
      if (measuring) meas_cycles++;
      observe_memory();
      for (int s = 0; s < SL; s++) observe_slice(s);
      drive_memory();
      for (int s = 0; s < SL; s++) drive_slice(s, rd_pct == 0 && alloc_pct == 0);
    end
  end

  // ---------------------------------------------------------------------------
  // Phases

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  function automatic bit all_idle();
    for (int s = 0; s < SL; s++) begin
      if (rd_out_count[s] != 0 || rd_valid[s] || !wb_idle[s] || reserved_count[s] != 0 || sent_count[s] != 0 ||
          fence_active[s] || fence_start[s])
        return 0;
    end
    return rd_list.size() == 0 && b_list.size() == 0 && !m_mem_rvalid && !m_mem_bvalid;
  endfunction

  task automatic drain(string name);
    int n;
    rd_pct = 0;
    alloc_pct = 0;
    n = 0;
    while (!all_idle()) begin
      @(posedge clk);
      n++;
      if (n > 20000) $fatal(1, "%s: traffic did not drain", name);
    end
    wait_cycles(4);
  endtask

  task automatic set_random_knobs();
    rd_pct = 40;
    alloc_pct = 30;
    cancel_pct = 10;
    send_delay_max = 6;
    hot_pct = 70;
    buf_ready_pct = 75;
    ar_ready_pct = 70;
    aw_ready_pct = 70;
    w_ready_pct = 70;
    rlat_min = 1;
    rlat_max = 60;
    blat_min = 1;
    blat_max = 60;
    rerr_pct = 5;
    werr_pct = 5;
    fence_pct = 2;
    in_order = 0;
  endtask

  task automatic check_final_memory();
    foreach (golden[l]) begin
      if (!uncertain.exists(l) && mem_value(l) !== golden[l])
        fail($sformatf("memory of line %h is stale", l));
    end
  endtask

  int  total_err_expected;
  int  total_err_seen;
  real ar_rate;
  real w_rate;

  initial begin
    for (int s = 0; s < SL; s++) begin
      rd_out_max[s] = 0;
      pend_max[s] = 0;
      rd_done_total[s] = 0;
      wr_done_total[s] = 0;
      rd_valid[s] = 1'b0;
      wb_alloc_valid[s] = 1'b0;
      wb_send_valid[s] = 1'b0;
      wb_cancel_valid[s] = 1'b0;
      fence_start[s] = 1'b0;
      fences_started[s] = 0;
      fences_done[s] = 0;
      fences_waited[s] = 0;
      fence_handovers[s] = 0;
    end
    m_mem_rvalid = 1'b0;
    m_mem_bvalid = 1'b0;

    // Reset at start
    rst = 1'b1;
    wait_cycles(5);
    rst <= 1'b0;

    // Mixed random traffic with errors and backpressure
    set_random_knobs();
    wait_cycles(30000);
    drain("random");
    total_err_expected = 0;
    total_err_seen = 0;
    for (int s = 0; s < SL; s++) begin
      total_err_expected += wr_err_expected[s];
      total_err_seen += wr_err_seen[s];
      if (wr_err_expected[s] != wr_err_seen[s])
        fail(
            $sformatf(
            "slice %0d saw %0d write errors, memory sent %0d", s, wr_err_seen[s], wr_err_expected[s]
            ));
    end
    if (total_err_expected == 0) fail("no write error was injected");
    check_final_memory();

    // Read limit: slow reads, no writes
    set_random_knobs();
    alloc_pct = 0;
    rd_pct = 100;
    rerr_pct = 0;
    rlat_min = 300;
    rlat_max = 400;
    hot_pct = 0;
    for (int s = 0; s < SL; s++) rd_out_max[s] = 0;
    wait_cycles(3000);
    drain("read limit");
    for (int s = 0; s < SL; s++)
    if (rd_out_max[s] != MAX_READS)
      fail($sformatf("slice %0d reached %0d reads, not the limit", s, rd_out_max[s]));

    // Pending list full: slow write responses, no reads
    set_random_knobs();
    rd_pct = 0;
    alloc_pct = 100;
    cancel_pct = 0;
    send_delay_max = 0;
    werr_pct = 0;
    blat_min = 300;
    blat_max = 400;
    hot_pct = 0;
    for (int s = 0; s < SL; s++) pend_max[s] = 0;
    wait_cycles(3000);
    drain("pending full");
    for (int s = 0; s < SL; s++)
    if (pend_max[s] != PEND)
      fail($sformatf("slice %0d held %0d pending writes, not the limit", s, pend_max[s]));

    // Reset in the middle of random traffic, twice
    for (int n = 0; n < 2; n++) begin
      set_random_knobs();
      first_after_reset = 0;
      wait_cycles(rand_range(2000, 4000));
      @(posedge clk);
      rst <= 1'b1;
      wait_cycles(rand_range(1, 4));
      rst <= 1'b0;
      wait_cycles(3);
      if (!first_after_reset) fail("first cycle after reset not seen");
      wait_cycles(5000);
      drain("after reset");
      check_final_memory();
    end

    // Streaming against a 100-cycle memory without backpressure
    rd_pct = 100;
    alloc_pct = 100;
    cancel_pct = 0;
    send_delay_max = 0;
    hot_pct = 0;
    buf_ready_pct = 100;
    ar_ready_pct = 100;
    aw_ready_pct = 100;
    w_ready_pct = 100;
    rlat_min = STREAM_LAT;
    rlat_max = STREAM_LAT;
    blat_min = STREAM_LAT;
    blat_max = STREAM_LAT;
    rerr_pct = 0;
    werr_pct = 0;
    in_order = 1;
    wait_cycles(1000);
    measuring = 1;
    wait_cycles(4000);
    measuring = 0;
    drain("stream");
    check_final_memory();
    ar_rate = real'(meas_ar) / real'(meas_cycles);
    w_rate  = real'(meas_w) / real'(meas_cycles);
    $display("stream: AR %0.3f, R %0.3f, W %0.3f lines per cycle over %0d cycles", ar_rate,
             real'(meas_r) / real'(meas_cycles), w_rate, meas_cycles);
    if (ar_rate < 0.85 || w_rate < 0.85) fail("streaming below 85% of the port");

    for (int s = 0; s < SL; s++)
    $display("slice %0d: %0d reads, %0d writes done", s, rd_done_total[s], wr_done_total[s]);

    // Fences that waited on writes
    for (int s = 0; s < SL; s++) begin
      $display("slice %0d: %0d fences started, %0d done, %0d waited for a response, %0d marks handed on",
               s, fences_started[s], fences_done[s], fences_waited[s], fence_handovers[s]);
      if (fences_waited[s] == 0) fail($sformatf("slice %0d: no fence waited for a write response", s));
      if (fence_handovers[s] == 0)
        fail($sformatf("slice %0d: no fence mark passed from a sent entry to its write", s));
    end

    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
