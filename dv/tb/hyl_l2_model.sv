// Private L2 model of one core, with the testbench's shared settings package

`timescale 1ns / 1ps
`include "hyl_defs.vh"

package hyl_tb_pkg;

  localparam int NUM_CORES = `HYL_NUM_CORES;
  localparam int NUM_TXIDS = 64;

  // L2 states, numbered as the reference model takes them
  localparam int ST_I = 0;
  localparam int ST_S = 1;
  localparam int ST_E = 2;
  localparam int ST_M = 3;
  localparam int ST_F = 4;

  typedef enum int {
    OP_LOAD,
    OP_STORE,
    OP_EVICT,
    OP_DELAY,
    OP_WAIT_IDLE,
    OP_FLUSH
  } op_kind_e;

  // What the L2 does with a line once its grant is installed
  typedef enum int {
    AFTER_KEEP,
    AFTER_DROP,
    AFTER_EVICT
  } after_e;

  typedef struct {
    op_kind_e kind;
    longint   line;
    after_e   after;
    bit       noisy;
    int       count;
  } l2_op_t;

  typedef struct {
    bit     random_on;
    int     issue_pct;
    int     load_weight;
    int     store_weight;
    int     evict_weight;
    int     noisy_pct;
    after_e load_after;
    int     delay_max;
    int     credit_pct;
    int     cos;
    int     snp_depth;
    int     drsp_depth;
    int     ddat_depth;
    int     ddat_credits;
    int     max_outstanding;
    bit     hold_evictions;
    bit     hold_compacks;
    bit     hold_snoops;
  } l2_cfg_t;

  typedef struct {
    longint requests;
    longint grants;
    longint err_grants;
    longint comps;
    longint loads;
    longint stores;
    longint evictions;
    longint silent_drops;
    longint snoops;
    longint snoops_on_invalid;
    longint snoops_on_m;
    longint snoops_once;
    longint once_on_m;
    longint snoops_on_pinned;
    longint upgrade_data;
    longint writebacks;
    longint wb_buffer_hits;
    longint beats;
    longint last_latency;
    longint max_latency;
    longint srsp_credit_max;
    longint request_cycles;
    longint eviction_cycles;
    longint stall_credit;
    longint stall_buffer;
    longint random_skipped;
    longint first_credit_cycle;
    longint first_request_cycle;
  } l2_stat_t;

  // One AXI burst of the I/O master, with data and strobes for writes only
  typedef struct {
    bit         write;
    int         id;
    longint     addr;
    int         len;
    int         size;
    int         burst;
    bit         lock;
    bit         expect_error;
    longint     serial;
    bit [255:0] data[];
    bit [31:0]  strb[];
  } io_burst_t;

  l2_cfg_t  l2_cfg      [NUM_CORES];
  l2_stat_t l2_stat     [NUM_CORES];
  l2_op_t   l2_ops      [NUM_CORES][$];
  longint   l2_hot      [NUM_CORES][$];
  bit       l2_idle     [NUM_CORES];

  longint   cycle;
  int       tb_seed;
  int       tb_errors;
  int       ref_errors;
  int       error_limit = 20;
  longint   trace_line = -1;
  bit       trace_all = 1'b0;

  function automatic void tb_error(string message);
    tb_errors++;
    $error("TB-ERROR cycle=%0d %s", cycle, message);
    if (tb_errors + ref_errors >= error_limit) $fatal(1, "error limit reached");
  endfunction

  // Non-zero return of a checking reference-model call
  function automatic void ref_check(int result);
    if (result != 0) begin
      ref_errors++;
      $error("reference model reported an error at cycle %0d", cycle);
      if (tb_errors + ref_errors >= error_limit) $fatal(1, "error limit reached");
    end
  endfunction

  function automatic int slice_of(longint line);
    bit [`HYL_LINE_W-1:0] l;
    bit [`HYL_SLICE_W-1:0] s;
    l = line[`HYL_LINE_W-1:0];
    s = `HYL_SLICE_OF(l);
    return int'(s);
  endfunction

  // Line in a given slice and set. Bits 41:39 each sit in exactly one fold
  // term, so they steer the slice without touching set or tag.
  function automatic longint make_line(int slice, int set, longint tag);
    bit [`HYL_LINE_W-1:0] l;
    bit [2:0] s;
    l = '0;
    l[`HYL_SET_W-1:0] = set[`HYL_SET_W-1:0];
    l[38:`HYL_SET_W] = tag[38-`HYL_SET_W:0];
    s = slice_of(longint'(l)) ^ slice[2:0];
    l[41:39] = s;
    return longint'(l);
  endfunction

  function automatic l2_op_t make_op(op_kind_e kind, longint line = 0, after_e after = AFTER_KEEP,
                                     bit noisy = 1'b0, int count = 0);
    l2_op_t op;
    op.kind  = kind;
    op.line  = line;
    op.after = after;
    op.noisy = noisy;
    op.count = count;
    return op;
  endfunction

  function automatic void default_l2_cfg(int core);
    l2_cfg[core].random_on       = 1'b0;
    l2_cfg[core].issue_pct       = 50;
    l2_cfg[core].load_weight     = 50;
    l2_cfg[core].store_weight    = 30;
    l2_cfg[core].evict_weight    = 20;
    l2_cfg[core].noisy_pct       = 50;
    l2_cfg[core].load_after      = AFTER_KEEP;
    l2_cfg[core].delay_max       = 0;
    l2_cfg[core].credit_pct      = 100;
    l2_cfg[core].cos             = 0;
    l2_cfg[core].snp_depth       = 4;
    l2_cfg[core].drsp_depth      = 4;
    l2_cfg[core].ddat_depth      = 8;
    l2_cfg[core].ddat_credits    = 0;
    l2_cfg[core].max_outstanding = NUM_TXIDS;
    l2_cfg[core].hold_evictions  = 1'b0;
    l2_cfg[core].hold_compacks   = 1'b0;
    l2_cfg[core].hold_snoops     = 1'b0;
  endfunction

endpackage

module hyl_l2_model #(
    parameter int CORE_ID = 0
) (
    input wire clk,
    input wire rst,

    output logic                   m_req_valid,
    output logic [ `HYL_REQ_W-1:0] m_req_flit,
    input  wire                    m_req_credit,
    output logic                   m_ursp_valid,
    output logic [`HYL_URSP_W-1:0] m_ursp_flit,
    input  wire                    m_ursp_credit,
    output logic                   m_srsp_valid,
    output logic [`HYL_SRSP_W-1:0] m_srsp_flit,
    input  wire                    m_srsp_credit,
    output logic                   m_udat_valid,
    output logic [`HYL_UDAT_W-1:0] m_udat_flit,
    input  wire                    m_udat_credit,

    input  wire                    s_snp_valid,
    input  wire [ `HYL_SNP_W-1:0]  s_snp_flit,
    output logic                   s_snp_credit,
    input  wire                    s_drsp_valid,
    input  wire [`HYL_DRSP_W-1:0]  s_drsp_flit,
    output logic                   s_drsp_credit,
    input  wire                    s_ddat_valid,
    input  wire [`HYL_DDAT_W-1:0]  s_ddat_flit,
    output logic                   s_ddat_credit
);

  import hyl_tb_pkg::*;
  import hyl_ref_dpi::*;

  // Upstream depths from the specification's channel table
  localparam int REQ_DEPTH = 2;
  localparam int URSP_DEPTH = 2;
  localparam int SRSP_DEPTH = 2;
  localparam int UDAT_DEPTH = 2;

  typedef struct {
    int         state;
    bit [511:0] data;
    bit         busy;
    bit         evicting;
    bit         evict_queued;
  } line_t;

  typedef struct {
    bit         valid;
    longint     line;
    int         opcode;
    bit         store;
    after_e     after;
    longint     sent;
    bit         beat0_seen;
    bit [255:0] beat0;
    int         slice;
    int         entry;
    int         grant;
    bit         err;
  } request_t;

  typedef struct {
    bit         valid;
    longint     line;
    bit         dirty;
    bit [511:0] data;
    longint     sent;
  } writeback_t;

  typedef struct {
    bit [`HYL_DDAT_W-1:0] flit;
    longint               due;
  } held_t;

  line_t                  lines          [longint];
  request_t               requests       [NUM_TXIDS];
  writeback_t             wb_buffer      [`HYL_NUM_SLICES];
  held_t                  snp_buffer     [$];
  held_t                  drsp_buffer    [$];
  held_t                  ddat_buffer    [$];
  bit [`HYL_SRSP_W-1:0]   srsp_queue     [$];
  bit [`HYL_UDAT_W-1:0]   udat_queue     [$];
  longint                 evict_list     [$];
  longint                 srsp_sent_at   [$];
  bit [`HYL_URSP_W-1:0]   held_evictions [$];
  bit [`HYL_UDAT_W-1:0]   held_beats     [$];
  bit [`HYL_SRSP_W-1:0]   held_acks      [$];

  int                     outstanding;
  int                     req_credits;
  int                     ursp_credits;
  int                     srsp_credits;
  int                     udat_credits;
  longint                 srsp_credits_seen;
  int                     snp_to_return;
  int                     drsp_to_return;
  int                     ddat_to_return;
  int                     snp_held_by_home;
  int                     drsp_held_by_home;
  int                     ddat_held_by_home;
  int                     ddat_reserved;
  int                     drsp_reserved;
  longint                 snp_last_release;
  longint                 drsp_last_release;
  longint                 ddat_last_release;
  int                     op_delay;
  bit                     expect_beat1;
  int                     beat1_txid;
  longint                 store_count;
  bit                     seeded = 1'b0;

  // Flits chosen in this cycle, driven at the end of the cycle
  bit                     req_out;
  bit [ `HYL_REQ_W-1:0]   req_out_flit;
  bit                     ursp_out;
  bit [`HYL_URSP_W-1:0]   ursp_out_flit;

  // Event trace of one line (+trace_line=HEX) or of every line (+trace_all).
  // Callers check tracing() before they format a message, so that no string
  // is built for an event that is not printed.
  function automatic bit tracing(longint line);
    return trace_all || line == trace_line;
  endfunction

  function automatic void trace(longint line, string what);
    if (tracing(line)) $display("cycle %0d core %0d line %0h: %s", cycle, CORE_ID, line, what);
  endfunction

  // Line bookkeeping

  function automatic void touch(longint line);
    if (!lines.exists(line)) begin
      lines[line].state        = ST_I;
      lines[line].data         = '0;
      lines[line].busy         = 1'b0;
      lines[line].evicting     = 1'b0;
      lines[line].evict_queued = 1'b0;
    end
  endfunction

  function automatic void set_state(longint line, int state);
    if (lines[line].state != state) begin
      if (tracing(line)) trace(line, $sformatf("state %0d -> %0d", lines[line].state, state));
      lines[line].state = state;
      ref_check(hyl_ref_l2_state(CORE_ID, line, state, cycle));
    end
  endfunction

  function automatic void load(longint line);
    l2_stat[CORE_ID].loads++;
    trace(line, "load");
    ref_check(hyl_ref_load_check(CORE_ID, line, lines[line].data, cycle));
  endfunction

  // A store writes the core number and a running count into one 64-bit word
  function automatic void store(longint line);
    int word;
    if (lines[line].state == ST_E) set_state(line, ST_M);
    if (lines[line].state != ST_M) begin
      tb_error($sformatf("core %0d stores to line %0h in state %0d", CORE_ID, line,
                         lines[line].state));
      return;
    end
    store_count++;
    word = $urandom_range(7);
    lines[line].data[word*64+:64] = {8'(CORE_ID), 8'hA5, store_count[47:0]};
    l2_stat[CORE_ID].stores++;
    if (tracing(line))
      trace(line, $sformatf("store word %0d = %0h", word, lines[line].data[word*64+:64]));
    hyl_ref_store(CORE_ID, line, lines[line].data, cycle);
  endfunction

  function automatic bit line_free(longint line);
    return !lines[line].busy && !lines[line].evicting && !lines[line].evict_queued;
  endfunction

  // Requests

  function automatic bit try_request(longint line, int opcode, bit is_store, after_e after);
    int txid;
    int first;
    int need_response;
    int cos;
    if (req_out) return 1'b0;
    if (req_credits == 0) begin
      l2_stat[CORE_ID].stall_credit++;
      return 1'b0;
    end
    need_response = (opcode == `HYL_REQ_UPGRADE) ? 1 : 0;
    if (outstanding >= l2_cfg[CORE_ID].max_outstanding ||
        ddat_reserved + 2 > l2_cfg[CORE_ID].ddat_depth ||
        drsp_reserved + need_response > l2_cfg[CORE_ID].drsp_depth) begin
      l2_stat[CORE_ID].stall_buffer++;
      return 1'b0;
    end

    txid  = -1;
    first = $urandom_range(NUM_TXIDS - 1);
    for (int k = 0; k < NUM_TXIDS; k++) begin
      if (txid < 0 && !requests[(first+k)%NUM_TXIDS].valid) txid = (first + k) % NUM_TXIDS;
    end
    if (txid < 0) return 1'b0;

    cos = l2_cfg[CORE_ID].cos;
    if (cos < 0) cos = $urandom_range(3);

    requests[txid].valid      = 1'b1;
    requests[txid].line       = line;
    requests[txid].opcode     = opcode;
    requests[txid].store      = is_store;
    requests[txid].after      = after;
    requests[txid].sent       = cycle + 1;
    requests[txid].beat0_seen = 1'b0;
    outstanding++;
    ddat_reserved += 2;
    drsp_reserved += need_response;
    lines[line].busy = 1'b1;
    req_credits--;

    req_out = 1'b1;
    req_out_flit = '0;
    req_out_flit[`HYL_REQ_OP] = opcode[2:0];
    req_out_flit[`HYL_REQ_LINE] = line[`HYL_LINE_W-1:0];
    req_out_flit[`HYL_REQ_TXID] = txid[5:0];
    req_out_flit[`HYL_REQ_COS] = cos[1:0];

    l2_stat[CORE_ID].requests++;
    if (tracing(line)) trace(line, $sformatf("request opcode %0d txid %0d", opcode, txid));
    if (l2_stat[CORE_ID].first_request_cycle < 0) l2_stat[CORE_ID].first_request_cycle = cycle + 1;
    ref_check(hyl_ref_request(CORE_ID, line, opcode, txid, cycle));
    return 1'b1;
  endfunction

  // Evictions: S, F and E may leave silently, M only by WriteBack

  function automatic bit try_evict(longint line, bit noisy);
    int state;
    int slice;
    bit [`HYL_UDAT_W-1:0] beat;
    bit [`HYL_URSP_W-1:0] message;
    state = lines[line].state;
    if (state == ST_I) return 1'b1;
    if (lines[line].busy) return 1'b0;
    if (state != ST_M && !noisy) begin
      set_state(line, ST_I);
      l2_stat[CORE_ID].silent_drops++;
      return 1'b1;
    end

    slice = slice_of(line);
    if (wb_buffer[slice].valid) return 1'b0;
    if (!l2_cfg[CORE_ID].hold_evictions && (ursp_out || ursp_credits == 0)) return 1'b0;
    if (drsp_reserved + 1 > l2_cfg[CORE_ID].drsp_depth) return 1'b0;

    wb_buffer[slice].valid = 1'b1;
    wb_buffer[slice].line  = line;
    wb_buffer[slice].dirty = (state == ST_M);
    wb_buffer[slice].data  = lines[line].data;
    wb_buffer[slice].sent  = cycle + 1;
    lines[line].evicting   = 1'b1;
    drsp_reserved++;

    message = '0;
    message[`HYL_URSP_OP] = (state == ST_M) ? `HYL_URSP_WRITE_BACK : `HYL_URSP_EVICT_CLEAN;
    message[`HYL_URSP_LINE] = line[`HYL_LINE_W-1:0];
    if (l2_cfg[CORE_ID].hold_evictions) begin
      held_evictions.push_back(message);
    end else begin
      ursp_credits--;
      ursp_out = 1'b1;
      ursp_out_flit = message;
    end
    if (state == ST_M) begin
      for (int b = 0; b < 2; b++) begin
        beat = '0;
        beat[`HYL_UDAT_KIND] = `HYL_UDAT_WRITE_BACK;
        beat[`HYL_UDAT_SLICE] = slice[2:0];
        beat[`HYL_UDAT_BEAT] = b[0];
        beat[`HYL_UDAT_DATA] = lines[line].data[b*256+:256];
        if (l2_cfg[CORE_ID].hold_evictions) held_beats.push_back(beat);
        else udat_queue.push_back(beat);
      end
    end

    l2_stat[CORE_ID].evictions++;
    if (state == ST_M) l2_stat[CORE_ID].writebacks++;
    if (tracing(line))
      trace(line, $sformatf("%s to slice %0d", (state == ST_M) ? "WriteBack" : "EvictClean",
                            slice));
    ref_check(hyl_ref_evict(CORE_ID, line, (state == ST_M) ? 0 : 1, cycle));
    set_state(line, ST_I);
    return 1'b1;
  endfunction

  function automatic void apply_after(longint line, after_e after);
    if (lines[line].state == ST_I) return;
    if (after == AFTER_DROP && lines[line].state != ST_M) begin
      set_state(line, ST_I);
      l2_stat[CORE_ID].silent_drops++;
    end else if (after == AFTER_DROP || after == AFTER_EVICT) begin
      lines[line].evict_queued = 1'b1;
      evict_list.push_back(line);
    end
  endfunction

  // Operations: returns 1 once the operation is done or its request is sent

  function automatic bit do_op(l2_op_t op);
    longint line;
    line = op.line;
    case (op.kind)
      OP_LOAD: begin
        touch(line);
        if (!line_free(line)) return 1'b0;
        if (lines[line].state != ST_I) begin
          load(line);
          apply_after(line, op.after);
          return 1'b1;
        end
        return try_request(line, `HYL_REQ_READ_SHARED, 1'b0, op.after);
      end
      OP_STORE: begin
        touch(line);
        if (!line_free(line)) return 1'b0;
        case (lines[line].state)
          ST_M, ST_E: begin
            store(line);
            apply_after(line, op.after);
            return 1'b1;
          end
          ST_S, ST_F: return try_request(line, `HYL_REQ_UPGRADE, 1'b1, op.after);
          default: return try_request(line, `HYL_REQ_READ_UNIQUE, 1'b1, op.after);
        endcase
      end
      OP_EVICT: begin
        touch(line);
        if (lines[line].evicting) return 1'b1;
        if (lines[line].busy || lines[line].evict_queued) return 1'b0;
        return try_evict(line, op.noisy);
      end
      OP_DELAY: begin
        op_delay = op.count;
        return 1'b1;
      end
      OP_WAIT_IDLE: return outstanding == 0 && evict_list.size() == 0 && !wb_pending();
      OP_FLUSH: begin
        foreach (lines[l]) begin
          if (lines[l].state != ST_I && !lines[l].evict_queued) begin
            if (lines[l].state == ST_M || op.noisy) begin
              lines[l].evict_queued = 1'b1;
              evict_list.push_back(l);
            end else if (!lines[l].busy) begin
              set_state(l, ST_I);
              l2_stat[CORE_ID].silent_drops++;
            end
          end
        end
        return 1'b1;
      end
      default: return 1'b1;
    endcase
  endfunction

  function automatic bit wb_pending();
    for (int s = 0; s < `HYL_NUM_SLICES; s++) if (wb_buffer[s].valid) return 1'b1;
    return 1'b0;
  endfunction

  // A few picks per cycle, so lines still busy with their last request or
  // eviction do not throttle the traffic
  function automatic void random_op();
    int     total;
    int     pick;
    longint line;
    l2_op_t op;
    if (l2_hot[CORE_ID].size() == 0) return;
    for (int tries = 0; tries < 8; tries++) begin
      line = l2_hot[CORE_ID][$urandom_range(l2_hot[CORE_ID].size() - 1)];
      touch(line);
      if (line_free(line)) break;
    end
    total = l2_cfg[CORE_ID].load_weight + l2_cfg[CORE_ID].store_weight +
            l2_cfg[CORE_ID].evict_weight;
    if (total <= 0) return;
    pick = $urandom_range(total - 1);
    if (pick < l2_cfg[CORE_ID].load_weight) begin
      op = make_op(OP_LOAD, line, l2_cfg[CORE_ID].load_after);
    end else if (pick < l2_cfg[CORE_ID].load_weight + l2_cfg[CORE_ID].store_weight) begin
      op = make_op(OP_STORE, line);
    end else begin
      op = make_op(OP_EVICT, line, AFTER_KEEP, $urandom_range(99) < l2_cfg[CORE_ID].noisy_pct);
    end
    if (!do_op(op)) l2_stat[CORE_ID].random_skipped++;
  endfunction

  // Grants

  function automatic void finish_request(int txid);
    bit [`HYL_SRSP_W-1:0] ack;
    ack = '0;
    ack[`HYL_SRSP_KIND] = `HYL_SRSP_COMP_ACK;
    ack[`HYL_SRSP_SLICE] = requests[txid].slice[2:0];
    ack[`HYL_SRSP_ENTRY] = requests[txid].entry[4:0];
    if (l2_cfg[CORE_ID].hold_compacks) held_acks.push_back(ack);
    else srsp_queue.push_back(ack);
    lines[requests[txid].line].busy = 1'b0;
    requests[txid].valid = 1'b0;
    outstanding--;
  endfunction

  function automatic void take_grant(int txid, bit [511:0] data);
    longint line;
    int     grant;
    int     state;
    bit     legal;
    line  = requests[txid].line;
    grant = requests[txid].grant;
    state = lines[line].state;

    if (requests[txid].slice != slice_of(line))
      tb_error($sformatf("core %0d txid %0d line %0h: grant from slice %0d, home is %0d", CORE_ID,
                         txid, line, requests[txid].slice, slice_of(line)));
    if (requests[txid].err) legal = (grant == `HYL_GRANT_NONE);
    else if (requests[txid].opcode == `HYL_REQ_READ_SHARED)
      legal = (grant == `HYL_GRANT_F || grant == `HYL_GRANT_E);
    else legal = (grant == `HYL_GRANT_E || grant == `HYL_GRANT_M);
    if (!legal)
      tb_error($sformatf("core %0d txid %0d line %0h opcode %0d: grant %0d err %0d", CORE_ID, txid,
                         line, requests[txid].opcode, grant, requests[txid].err));
    if (requests[txid].opcode == `HYL_REQ_UPGRADE && state != ST_I)
      tb_error($sformatf("core %0d line %0h: data for an Upgrade while the copy is still %0d",
                         CORE_ID, line, state));
    if (requests[txid].opcode == `HYL_REQ_UPGRADE) l2_stat[CORE_ID].upgrade_data++;

    l2_stat[CORE_ID].grants++;
    l2_stat[CORE_ID].request_cycles += cycle - requests[txid].sent;
    if (tracing(line))
      trace(line, $sformatf("grant %0d err %0d txid %0d slice %0d entry %0d", grant,
                            requests[txid].err, txid, requests[txid].slice, requests[txid].entry));
    ref_check(hyl_ref_grant(CORE_ID, line, txid, grant, requests[txid].err, cycle));
    ddat_reserved -= 2;
    if (requests[txid].opcode == `HYL_REQ_UPGRADE) drsp_reserved--;

    if (requests[txid].err) begin
      l2_stat[CORE_ID].err_grants++;
      set_state(line, ST_I);
      finish_request(txid);
      return;
    end

    lines[line].data = data;
    case (grant)
      `HYL_GRANT_F: set_state(line, ST_F);
      `HYL_GRANT_E: set_state(line, ST_E);
      default:      set_state(line, ST_M);
    endcase
    ref_check(hyl_ref_load_check(CORE_ID, line, data, cycle));
    if (requests[txid].store) store(line);
    finish_request(txid);
    apply_after(line, requests[txid].after);
  endfunction

  function automatic void take_comp(bit [`HYL_DRSP_W-1:0] flit);
    int     txid;
    longint line;
    txid = int'(flit[`HYL_DRSP_TXID]);
    if (!requests[txid].valid || requests[txid].opcode != `HYL_REQ_UPGRADE) begin
      tb_error($sformatf("core %0d: Comp for txid %0d with no Upgrade outstanding", CORE_ID, txid));
      return;
    end
    line = requests[txid].line;
    requests[txid].slice = int'(flit[`HYL_DRSP_SLICE]);
    requests[txid].entry = int'(flit[`HYL_DRSP_ENTRY]);
    if (flit[`HYL_DRSP_ERR]) tb_error($sformatf("core %0d: Comp with err set", CORE_ID));
    if (requests[txid].slice != slice_of(line))
      tb_error($sformatf("core %0d line %0h: Comp from slice %0d, home is %0d", CORE_ID, line,
                         requests[txid].slice, slice_of(line)));
    if (lines[line].state != ST_S && lines[line].state != ST_F)
      tb_error($sformatf("core %0d line %0h: Comp for an Upgrade whose copy was invalidated",
                         CORE_ID, line));

    l2_stat[CORE_ID].comps++;
    if (tracing(line)) trace(line, $sformatf("Comp txid %0d", txid));
    l2_stat[CORE_ID].grants++;
    ref_check(hyl_ref_grant(CORE_ID, line, txid, `HYL_GRANT_E, 0, cycle));
    ddat_reserved -= 2;
    drsp_reserved--;
    if (lines[line].state != ST_I) begin
      set_state(line, ST_E);
      load(line);
      if (requests[txid].store) store(line);
    end
    finish_request(txid);
    apply_after(line, requests[txid].after);
  endfunction

  function automatic void take_response(bit [`HYL_DRSP_W-1:0] flit);
    int slice;
    case (flit[`HYL_DRSP_OP])
      `HYL_DRSP_COMP: take_comp(flit);
      `HYL_DRSP_WB_ACK: begin
        slice = int'(flit[`HYL_DRSP_SLICE]);
        if (flit[`HYL_DRSP_TXID] != 0 || flit[`HYL_DRSP_ERR])
          tb_error($sformatf("core %0d: WbAck with txid %0d err %0d", CORE_ID,
                             flit[`HYL_DRSP_TXID], flit[`HYL_DRSP_ERR]));
        if (!wb_buffer[slice].valid) begin
          tb_error($sformatf("core %0d: WbAck from slice %0d with no eviction outstanding",
                             CORE_ID, slice));
        end else begin
          if (tracing(wb_buffer[slice].line))
            trace(wb_buffer[slice].line, $sformatf("WbAck from slice %0d", slice));
          l2_stat[CORE_ID].eviction_cycles += cycle - wb_buffer[slice].sent;
          lines[wb_buffer[slice].line].evicting = 1'b0;
          wb_buffer[slice].valid = 1'b0;
          drsp_reserved--;
        end
      end
      default:
      tb_error($sformatf("core %0d: I/O response opcode %0d on a core port", CORE_ID,
                         flit[`HYL_DRSP_OP]));
    endcase
  endfunction

  // Snoops, answered per the snoop-response table

  function automatic void take_snoop(bit [`HYL_SNP_W-1:0] flit);
    int                   opcode;
    longint               line;
    int                   slice;
    int                   entry;
    int                   state;
    int                   final_state;
    bit                   data;
    bit                   dirty;
    bit [511:0]           value;
    bit [`HYL_SRSP_W-1:0] response;
    bit [`HYL_UDAT_W-1:0] beat;

    opcode = int'(flit[`HYL_SNP_OP]);
    line   = longint'(flit[`HYL_SNP_LINE]);
    slice  = int'(flit[`HYL_SNP_SLICE]);
    entry  = int'(flit[`HYL_SNP_ENTRY]);
    touch(line);
    state = lines[line].state;
    value = lines[line].data;
    data  = 1'b0;
    dirty = 1'b0;
    l2_stat[CORE_ID].snoops++;
    if (opcode == `HYL_SNP_ONCE) l2_stat[CORE_ID].snoops_once++;
    if (opcode == `HYL_SNP_ONCE && state == ST_M) l2_stat[CORE_ID].once_on_m++;
    foreach (requests[t]) begin
      if (requests[t].valid && requests[t].line == line && requests[t].opcode == `HYL_REQ_UPGRADE)
        l2_stat[CORE_ID].snoops_on_pinned++;
    end
    if (slice != slice_of(line))
      tb_error($sformatf("core %0d: snoop of line %0h from slice %0d, home is %0d", CORE_ID, line,
                         slice, slice_of(line)));

    if (wb_buffer[slice_of(line)].valid && wb_buffer[slice_of(line)].line == line) begin
      final_state = `HYL_FINAL_I;
      data  = wb_buffer[slice_of(line)].dirty;
      dirty = data;
      value = wb_buffer[slice_of(line)].data;
      l2_stat[CORE_ID].wb_buffer_hits++;
    end else begin
      if (state == ST_I) l2_stat[CORE_ID].snoops_on_invalid++;
      if (state == ST_M) l2_stat[CORE_ID].snoops_on_m++;
      case (opcode)
        `HYL_SNP_SHARED: begin
          data = (state != ST_I && state != ST_S);
          final_state = (state == ST_I) ? `HYL_FINAL_I : `HYL_FINAL_S;
        end
        `HYL_SNP_UNIQUE: begin
          data = (state != ST_I && state != ST_S);
          final_state = `HYL_FINAL_I;
        end
        `HYL_SNP_INV: begin
          data = (state == ST_M);
          final_state = `HYL_FINAL_I;
        end
        default: begin
          data = (state == ST_M);
          final_state = (state == ST_I) ? `HYL_FINAL_I : `HYL_FINAL_KEEP;
        end
      endcase
      dirty = data && (state == ST_M);
      if (final_state == `HYL_FINAL_I) set_state(line, ST_I);
      else if (final_state == `HYL_FINAL_S) set_state(line, ST_S);
    end

    if (tracing(line))
      trace(line, $sformatf("snoop %0d from slice %0d entry %0d: final %0d data %0d dirty %0d",
                            opcode, slice, entry, final_state, data, dirty));
    response = '0;
    response[`HYL_SRSP_KIND] = `HYL_SRSP_SNP_RESP;
    response[`HYL_SRSP_SLICE] = slice[2:0];
    response[`HYL_SRSP_ENTRY] = entry[4:0];
    response[`HYL_SRSP_FINAL] = final_state[1:0];
    response[`HYL_SRSP_DATA] = data;
    response[`HYL_SRSP_DIRTY] = dirty;
    srsp_queue.push_back(response);
    if (data) begin
      for (int b = 0; b < 2; b++) begin
        beat = '0;
        beat[`HYL_UDAT_KIND] = `HYL_UDAT_SNOOP;
        beat[`HYL_UDAT_SLICE] = slice[2:0];
        beat[`HYL_UDAT_ENTRY] = entry[4:0];
        beat[`HYL_UDAT_BEAT] = b[0];
        beat[`HYL_UDAT_DATA] = value[b*256+:256];
        udat_queue.push_back(beat);
      end
    end
    ref_check(hyl_ref_snoop_resp(CORE_ID, slice, entry, final_state, int'(data), int'(dirty),
                                 cycle));
  endfunction

  // Data beats: two per line, beat 0 first, never interleaved on the port

  function automatic void check_beat_order(bit [`HYL_DDAT_W-1:0] flit);
    int txid;
    txid = int'(flit[`HYL_DDAT_TXID]);
    if (expect_beat1) begin
      if (!flit[`HYL_DDAT_BEAT] || txid != beat1_txid)
        tb_error($sformatf("core %0d: beat %0d of txid %0d where beat 1 of txid %0d was due",
                           CORE_ID, flit[`HYL_DDAT_BEAT], txid, beat1_txid));
      expect_beat1 = 1'b0;
    end else if (flit[`HYL_DDAT_BEAT]) begin
      tb_error($sformatf("core %0d: beat 1 of txid %0d arrived first", CORE_ID, txid));
    end else begin
      expect_beat1 = 1'b1;
      beat1_txid   = txid;
      if (requests[txid].valid && !requests[txid].beat0_seen) begin
        l2_stat[CORE_ID].last_latency = cycle - requests[txid].sent;
        if (l2_stat[CORE_ID].last_latency > l2_stat[CORE_ID].max_latency)
          l2_stat[CORE_ID].max_latency = l2_stat[CORE_ID].last_latency;
      end
    end
  endfunction

  function automatic void take_beat(bit [`HYL_DDAT_W-1:0] flit);
    int txid;
    txid = int'(flit[`HYL_DDAT_TXID]);
    l2_stat[CORE_ID].beats++;
    if (!requests[txid].valid) begin
      tb_error($sformatf("core %0d: data beat for txid %0d with no request", CORE_ID, txid));
      return;
    end
    if (!flit[`HYL_DDAT_BEAT]) begin
      requests[txid].beat0_seen = 1'b1;
      requests[txid].beat0 = flit[`HYL_DDAT_DATA];
      requests[txid].slice = int'(flit[`HYL_DDAT_SLICE]);
      requests[txid].entry = int'(flit[`HYL_DDAT_ENTRY]);
      requests[txid].grant = int'(flit[`HYL_DDAT_GRANT]);
      requests[txid].err = flit[`HYL_DDAT_ERR];
    end else if (!requests[txid].beat0_seen) begin
      tb_error($sformatf("core %0d: beat 1 of txid %0d without beat 0", CORE_ID, txid));
    end else begin
      if (requests[txid].slice != int'(flit[`HYL_DDAT_SLICE]) ||
          requests[txid].entry != int'(flit[`HYL_DDAT_ENTRY]) ||
          requests[txid].grant != int'(flit[`HYL_DDAT_GRANT]) ||
          requests[txid].err != flit[`HYL_DDAT_ERR])
        tb_error($sformatf("core %0d txid %0d: the two beats disagree on slice, entry, grant or err",
                           CORE_ID, txid));
      take_grant(txid, {flit[`HYL_DDAT_DATA], requests[txid].beat0});
    end
  endfunction

  function automatic longint release_time(longint last);
    longint at;
    at = cycle + longint'($urandom_range(l2_cfg[CORE_ID].delay_max));
    return (at > last) ? at : last;
  endfunction

  function automatic bit credit_now();
    return $urandom_range(99) < l2_cfg[CORE_ID].credit_pct;
  endfunction

  function automatic void reset_model();
    lines.delete();
    foreach (requests[t]) requests[t].valid = 1'b0;
    foreach (wb_buffer[s]) wb_buffer[s].valid = 1'b0;
    snp_buffer.delete();
    drsp_buffer.delete();
    ddat_buffer.delete();
    srsp_queue.delete();
    udat_queue.delete();
    evict_list.delete();
    srsp_sent_at.delete();
    held_evictions.delete();
    held_beats.delete();
    held_acks.delete();
    outstanding       = 0;
    req_credits       = 0;
    ursp_credits      = 0;
    srsp_credits      = 0;
    udat_credits      = 0;
    srsp_credits_seen = 0;
    snp_to_return     = l2_cfg[CORE_ID].snp_depth;
    drsp_to_return    = l2_cfg[CORE_ID].drsp_depth;
    // A data buffer deeper than the 63 credits the block counts offers fewer credits
    ddat_to_return    = (l2_cfg[CORE_ID].ddat_credits > 0) ? l2_cfg[CORE_ID].ddat_credits :
        l2_cfg[CORE_ID].ddat_depth;
    snp_held_by_home  = 0;
    drsp_held_by_home = 0;
    ddat_held_by_home = 0;
    ddat_reserved     = 0;
    drsp_reserved     = 0;
    snp_last_release  = 0;
    drsp_last_release = 0;
    ddat_last_release = 0;
    op_delay          = 0;
    expect_beat1      = 1'b0;
    beat1_txid        = 0;
    store_count       = 0;
    l2_stat[CORE_ID].first_credit_cycle  = -1;
    l2_stat[CORE_ID].first_request_cycle = -1;
  endfunction

  function automatic void count_credit(string name, ref int counter, input int depth);
    counter++;
    if (counter > depth)
      tb_error($sformatf("core %0d: %s credits %0d above the depth of %0d", CORE_ID, name, counter,
                         depth));
  endfunction

  function automatic void accept(string name, ref int held, ref held_t buffer[$],
                                 ref longint last, input bit [`HYL_DDAT_W-1:0] flit);
    held_t slot;
    if (held == 0) tb_error($sformatf("core %0d: %s flit without a credit", CORE_ID, name));
    else held--;
    slot.flit = flit;
    slot.due = release_time(last);
    last = slot.due;
    buffer.push_back(slot);
  endfunction

  always @(posedge clk) begin
    if (!seeded) begin
      void'($urandom(tb_seed * 131 + CORE_ID * 7919 + 1));
      seeded = 1'b1;
    end

    req_out  = 1'b0;
    ursp_out = 1'b0;

    if (rst) begin
      reset_model();
      m_req_valid   <= 1'b0;
      m_ursp_valid  <= 1'b0;
      m_srsp_valid  <= 1'b0;
      m_udat_valid  <= 1'b0;
      m_req_flit    <= '0;
      m_ursp_flit   <= '0;
      m_srsp_flit   <= '0;
      m_udat_flit   <= '0;
      s_snp_credit  <= 1'b0;
      s_drsp_credit <= 1'b0;
      s_ddat_credit <= 1'b0;
      l2_idle[CORE_ID] = 1'b0;
    end else begin
      // Upstream credits from the block
      if (m_req_credit) begin
        count_credit("request", req_credits, REQ_DEPTH);
        if (l2_stat[CORE_ID].first_credit_cycle < 0) l2_stat[CORE_ID].first_credit_cycle = cycle;
      end
      if (m_ursp_credit) count_credit("response", ursp_credits, URSP_DEPTH);
      if (m_udat_credit) count_credit("data", udat_credits, UDAT_DEPTH);
      if (m_srsp_credit) begin
        count_credit("snoop-response", srsp_credits, SRSP_DEPTH);
        srsp_credits_seen++;
        if (srsp_credits_seen > SRSP_DEPTH && srsp_sent_at.size() > 0) begin
          longint waited;
          waited = cycle - srsp_sent_at.pop_front();
          if (waited > l2_stat[CORE_ID].srsp_credit_max) l2_stat[CORE_ID].srsp_credit_max = waited;
        end
      end

      // Downstream flits into the buffers
      if (s_ddat_valid) begin
        check_beat_order(s_ddat_flit);
        accept("data", ddat_held_by_home, ddat_buffer, ddat_last_release, s_ddat_flit);
      end
      if (s_drsp_valid)
        accept("response", drsp_held_by_home, drsp_buffer, drsp_last_release,
               {{(`HYL_DDAT_W - `HYL_DRSP_W) {1'b0}}, s_drsp_flit});
      if (s_snp_valid) begin
        ref_check(hyl_ref_snoop(CORE_ID, int'(s_snp_flit[`HYL_SNP_SLICE]),
                                int'(s_snp_flit[`HYL_SNP_ENTRY]),
                                longint'(s_snp_flit[`HYL_SNP_LINE]),
                                int'(s_snp_flit[`HYL_SNP_OP]), cycle));
        accept("snoop", snp_held_by_home, snp_buffer, snp_last_release,
               {{(`HYL_DDAT_W - `HYL_SNP_W) {1'b0}}, s_snp_flit});
      end

      // One entry of each buffer per cycle
      if (ddat_buffer.size() > 0 && ddat_buffer[0].due <= cycle) begin
        take_beat(ddat_buffer.pop_front().flit);
        ddat_to_return++;
      end
      if (drsp_buffer.size() > 0 && drsp_buffer[0].due <= cycle) begin
        take_response(drsp_buffer.pop_front().flit[`HYL_DRSP_W-1:0]);
        drsp_to_return++;
      end
      if (snp_buffer.size() > 0 && snp_buffer[0].due <= cycle && !l2_cfg[CORE_ID].hold_snoops) begin
        take_snoop(snp_buffer.pop_front().flit[`HYL_SNP_W-1:0]);
        snp_to_return++;
      end

      // Queued evictions
      for (int k = 0; k < evict_list.size() && k < 8; k++) begin
        longint line;
        line = evict_list[k];
        if (lines[line].state == ST_I) begin
          lines[line].evict_queued = 1'b0;
          evict_list.delete(k);
          break;
        end
        if (!lines[line].busy && try_evict(line, 1'b1)) begin
          lines[line].evict_queued = 1'b0;
          evict_list.delete(k);
          break;
        end
      end

      // Held evictions and CompAcks leave once released, in order
      if (!l2_cfg[CORE_ID].hold_compacks)
        while (held_acks.size() > 0) srsp_queue.push_back(held_acks.pop_front());
      if (!l2_cfg[CORE_ID].hold_evictions && held_evictions.size() > 0 && !ursp_out &&
          ursp_credits > 0) begin
        ursp_out = 1'b1;
        ursp_out_flit = held_evictions.pop_front();
        ursp_credits--;
        if (ursp_out_flit[`HYL_URSP_OP] == `HYL_URSP_WRITE_BACK) begin
          udat_queue.push_back(held_beats.pop_front());
          udat_queue.push_back(held_beats.pop_front());
        end
      end

      // Directed operations first, random traffic when none are queued
      if (op_delay > 0) begin
        op_delay--;
      end else if (l2_ops[CORE_ID].size() > 0) begin
        if (do_op(l2_ops[CORE_ID][0])) void'(l2_ops[CORE_ID].pop_front());
      end else if (l2_cfg[CORE_ID].random_on && $urandom_range(99) < l2_cfg[CORE_ID].issue_pct) begin
        random_op();
      end

      // Upstream flits
      m_req_valid  <= req_out;
      m_req_flit   <= req_out_flit;
      m_ursp_valid <= ursp_out;
      m_ursp_flit  <= ursp_out_flit;
      if (srsp_queue.size() > 0 && srsp_credits > 0) begin
        m_srsp_valid <= 1'b1;
        m_srsp_flit  <= srsp_queue.pop_front();
        srsp_credits--;
        srsp_sent_at.push_back(cycle + 1);
      end else begin
        m_srsp_valid <= 1'b0;
      end
      if (udat_queue.size() > 0 && udat_credits > 0) begin
        m_udat_valid <= 1'b1;
        m_udat_flit  <= udat_queue.pop_front();
        udat_credits--;
      end else begin
        m_udat_valid <= 1'b0;
      end

      // Downstream credits back to the block
      s_snp_credit  <= 1'b0;
      s_drsp_credit <= 1'b0;
      s_ddat_credit <= 1'b0;
      if (snp_to_return > 0 && credit_now()) begin
        s_snp_credit <= 1'b1;
        snp_to_return--;
        snp_held_by_home++;
      end
      if (drsp_to_return > 0 && credit_now()) begin
        s_drsp_credit <= 1'b1;
        drsp_to_return--;
        drsp_held_by_home++;
      end
      if (ddat_to_return > 0 && credit_now()) begin
        s_ddat_credit <= 1'b1;
        ddat_to_return--;
        ddat_held_by_home++;
      end

      l2_idle[CORE_ID] = l2_ops[CORE_ID].size() == 0 && op_delay == 0 && outstanding == 0 &&
          evict_list.size() == 0 && !wb_pending() && srsp_queue.size() == 0 &&
          udat_queue.size() == 0 && snp_buffer.size() == 0 && drsp_buffer.size() == 0 &&
          ddat_buffer.size() == 0 && held_acks.size() == 0 && held_evictions.size() == 0;
    end
  end

  // Dump of what is still open, for hang reports
  function automatic void report_open();
    foreach (requests[t]) begin
      if (requests[t].valid)
        $display("  core %0d txid %0d line %0h opcode %0d sent %0d beat0 %0d", CORE_ID, t,
                 requests[t].line, requests[t].opcode, requests[t].sent, requests[t].beat0_seen);
    end
    foreach (wb_buffer[s]) begin
      if (wb_buffer[s].valid)
        $display("  core %0d eviction to slice %0d line %0h dirty %0d", CORE_ID, s,
                 wb_buffer[s].line, wb_buffer[s].dirty);
    end
    $display("  core %0d credits req %0d ursp %0d srsp %0d udat %0d, queued srsp %0d udat %0d evict %0d ops %0d",
             CORE_ID, req_credits, ursp_credits, srsp_credits, udat_credits, srsp_queue.size(),
             udat_queue.size(), evict_list.size(), l2_ops[CORE_ID].size());
  endfunction

endmodule
