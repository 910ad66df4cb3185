`include "hyl_defs.vh"

// Senders from the tracker entries toward the fabric and the memory handler:
// read data through the fabric's match, WbAck, Comp, IoReady and IoDone
// responses, writeback buffer sends and cancels, and the memory read queue.
// Each sender picks round-robin among the entries that ask, starting above
// the entry it served last, and selects the entry's fields with AND-OR muxes.
module hyl_tracker_send #(
    parameter [`HYL_SLICE_W-1:0] SLICE_ID = 0,
    parameter SET_W = `HYL_SET_W,
    parameter NUM_ENT = `HYL_ENTRIES
) (
    input wire clk,
    input wire rst,

    // Entry state
    input wire [             NUM_ENT-1:0] ent_ddat_ready,
    input wire [             NUM_ENT-1:0] ent_comp_pend,
    input wire [             NUM_ENT-1:0] ent_send_req,
    input wire [             NUM_ENT-1:0] ent_cancel_req,
    input wire [             NUM_ENT-1:0] ent_io,
    input wire [             NUM_ENT-1:0] ent_io_ended,
    input wire [ `HYL_LINE_W*NUM_ENT-1:0] ent_line,
    input wire [`HYL_AGENT_W*NUM_ENT-1:0] ent_agent,
    input wire [ `HYL_TXID_W*NUM_ENT-1:0] ent_txid,
    input wire [           2*NUM_ENT-1:0] ent_grant,
    input wire [   `HYL_WB_W*NUM_ENT-1:0] ent_wb_index,

    // Read data
    input  wire                       arr_beat0,
    input  wire [   `HYL_ENTRY_W-1:0] arr_entry,
    input  wire                       write_in_3,
    input  wire                       deliver_last,
    input  wire [   `HYL_ENTRY_W-1:0] deliver_entry,
    output wire [`HYL_NUM_AGENTS-1:0] m_ddat_req,
    input  wire                       m_ddat_go,
    input  wire [   `HYL_AGENT_W-1:0] m_ddat_go_agent,
    output wire                       m_ddat_valid,
    output wire [    `HYL_DDAT_W-1:0] m_ddat_flit,
    output wire                       out_rd_valid,
    input  wire                       out_rd_ready,
    output wire [    `HYL_SLOT_W-1:0] out_rd_slot,
    output wire                       out_rd_beat,
    input  wire                       out_rd_data_valid,
    input  wire [    `HYL_BEAT_W-1:0] out_rd_data,
    input  wire                       out_rd_err,
    output wire                       go_take,
    output wire [        NUM_ENT-1:0] go_first,

    // Responses
    input  wire                                slot_commit,
    input  wire [             `HYL_CORE_W-1:0] slot_commit_core,
    output wire                                m_drsp_valid,
    input  wire                                m_drsp_ready,
    output wire [`HYL_AGENT_W+`HYL_DRSP_W-1:0] m_drsp_flit,
    output wire [                 NUM_ENT-1:0] comp_sent,

    // Writeback buffer sends and cancels
    input  wire                   victim_valid,
    input  wire [  `HYL_WB_W-1:0] victim_index,
    input  wire [`HYL_LINE_W-1:0] victim_line,
    input  wire                   w_wb_drop,
    input  wire [  `HYL_WB_W-1:0] w_wb_index,
    output wire                   wb_send_valid,
    output wire [  `HYL_WB_W-1:0] wb_send_index,
    output wire [`HYL_LINE_W-1:0] wb_send_line,
    output wire                   wb_cancel_valid,
    output wire [  `HYL_WB_W-1:0] wb_cancel_index,
    output wire [    NUM_ENT-1:0] wb_req_ack,

    // Memory reads
    input  wire                    read_push,
    input  wire [`HYL_ENTRY_W-1:0] read_entry,
    output wire                    read_room,
    output wire                    rd_valid,
    input  wire                    rd_ready,
    output wire [`HYL_ENTRY_W-1:0] rd_entry,
    output wire [ `HYL_LINE_W-1:0] rd_line
);

  integer i;

  `include "hyl_onehot.vh"

  // Victim lines by writeback buffer entry. A victim lies in the set of the
  // entry that evicts it, so only the bits above the set index are kept and
  // the set comes back from the entry's own line.
  reg [`HYL_LINE_W-1:SET_W] victim_high_reg[0:`HYL_WB_ENTRIES-1];
  wire unused_victim_set = &{1'b0, victim_line[SET_W-1:0]};
  always @(posedge clk) begin
    if (victim_valid) begin
      victim_high_reg[victim_index] <= victim_line[`HYL_LINE_W-1:SET_W];
    end
  end

  // Entry each sender served last
  reg [`HYL_ENTRY_W-1:0] go_last_reg;
  reg [`HYL_ENTRY_W-1:0] comp_last_reg;
  reg [`HYL_ENTRY_W-1:0] send_last_reg;
  reg [`HYL_ENTRY_W-1:0] cancel_last_reg;

  // Writeback sends and cancels, one of each per cycle
  wire [NUM_ENT-1:0] send_first = first_after(ent_send_req, send_last_reg);
  wire [NUM_ENT-1:0] cancel_first = first_after(ent_cancel_req, cancel_last_reg);
  reg [`HYL_WB_W-1:0] send_index;
  reg [`HYL_WB_W-1:0] cancel_index;
  reg [`HYL_LINE_W-1:0] send_own_line;
  reg send_maint;
  always @(*) begin
    send_index    = {`HYL_WB_W{1'b0}};
    cancel_index  = {`HYL_WB_W{1'b0}};
    send_own_line = {`HYL_LINE_W{1'b0}};
    send_maint    = 1'b0;
    for (i = 0; i < NUM_ENT; i = i + 1) begin
      if (send_first[i]) begin
        send_index    = send_index | ent_wb_index[i*`HYL_WB_W+:`HYL_WB_W];
        send_own_line = send_own_line | ent_line[i*`HYL_LINE_W+:`HYL_LINE_W];
        send_maint    = send_maint |
            (ent_agent[i*`HYL_AGENT_W+:`HYL_AGENT_W] == `HYL_MAINT_AGENT);
      end
      if (cancel_first[i]) begin
        cancel_index = cancel_index | ent_wb_index[i*`HYL_WB_W+:`HYL_WB_W];
      end
    end
  end
  assign wb_send_valid = |ent_send_req;
  assign wb_send_index = send_index;
  // A maintenance entry's own line is the one it writes
  assign wb_send_line = send_maint ? send_own_line :
      {victim_high_reg[send_index], send_own_line[SET_W-1:0]};
  assign wb_cancel_valid = w_wb_drop || (|ent_cancel_req);
  assign wb_cancel_index = w_wb_drop ? w_wb_index : cancel_index;
  wire cancel_ack = wb_cancel_valid && !w_wb_drop;
  assign wb_req_ack = (send_first & {NUM_ENT{wb_send_valid}}) | (cancel_first & {NUM_ENT{cancel_ack}});

  always @(posedge clk) begin
    if (rst) begin
      send_last_reg   <= {`HYL_ENTRY_W{1'b0}};
      cancel_last_reg <= {`HYL_ENTRY_W{1'b0}};
    end else begin
      if (wb_send_valid) begin
        send_last_reg <= entry_of(send_first);
      end
      if (cancel_ack) begin
        cancel_last_reg <= entry_of(cancel_first);
      end
    end
  end

  // Memory reads in the order they were decided
  wire [5:0] read_fifo_count;
  wire unused_read_fifo = &{1'b0, read_fifo_count};

  hyl_fifo #(
      .DEPTH(NUM_ENT),
      .WIDTH(`HYL_ENTRY_W)
  ) u_read_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(read_push),
      .s_ready(read_room),
      .s_data (read_entry),
      .m_valid(rd_valid),
      .m_ready(rd_ready),
      .m_data (rd_entry),
      .count  (read_fifo_count)
  );

  assign rd_line = ent_line[rd_entry*`HYL_LINE_W+:`HYL_LINE_W];

  // Read data toward the fabric. The match is registered, so a destination's
  // go arrives two cycles after the request. Beat 0 is read from the buffer in
  // the cycle after the go and leaves in the next. A request is held back when
  // a data array write would take the buffer's read port in the cycle our
  // beat 0 read needs it. The fabric drops a request left up in the cycle of
  // the go that empties it, so none is masked here.
  reg [`HYL_NUM_AGENTS-1:0] ddat_want;
  always @(*) begin
    ddat_want = {`HYL_NUM_AGENTS{1'b0}};
    for (i = 0; i < NUM_ENT; i = i + 1) begin
      if (ent_ddat_ready[i]) begin
        ddat_want[ent_agent[i*`HYL_AGENT_W+:`HYL_AGENT_W]] = 1'b1;
      end
    end
    if (arr_beat0) begin
      ddat_want[ent_agent[arr_entry*`HYL_AGENT_W+:`HYL_AGENT_W]] = 1'b1;
    end
  end
  assign m_ddat_req = write_in_3 ? {`HYL_NUM_AGENTS{1'b0}} : ddat_want;

  // An entry made ready by its grant pass's write stage lets a go in the
  // next cycle pass to another entry of the same destination. That go was
  // asked for before our entry was ready, and taking it would send beat 0
  // in the cycle ahead of the commit, which trails the write stage by four.
  reg [NUM_ENT-1:0] go_match;
  always @(*) begin
    for (i = 0; i < NUM_ENT; i = i + 1) begin
      go_match[i] = ent_ddat_ready[i] &&
          (ent_agent[i*`HYL_AGENT_W+:`HYL_AGENT_W] == m_ddat_go_agent) &&
          !(deliver_last && (deliver_entry == i[`HYL_ENTRY_W-1:0]));
    end
  end
  // The pick stays combinational from the go, and the round-robin adds an
  // AND in front of the lowest-bit picks and a 2:1 mux behind them
  assign go_first = first_after(go_match, go_last_reg);
  wire [`HYL_ENTRY_W-1:0] go_entry = entry_of(go_first);
  assign go_take = m_ddat_go && (|go_match);

  reg [1:0] beat_valid_reg;
  reg [`HYL_ENTRY_W-1:0] beat_entry_reg[0:2];
  always @(posedge clk) begin
    if (rst) begin
      beat_valid_reg <= 2'd0;
      go_last_reg    <= {`HYL_ENTRY_W{1'b0}};
    end else begin
      beat_valid_reg <= {beat_valid_reg[0], go_take};
      if (go_take) begin
        go_last_reg <= go_entry;
      end
    end
    beat_entry_reg[0] <= go_entry;
    beat_entry_reg[1] <= beat_entry_reg[0];
    beat_entry_reg[2] <= beat_entry_reg[1];
  end

  // The buffer never refuses these reads; the bound checker asserts it
  wire unused_out_rd_ready = out_rd_ready;
  assign out_rd_valid = beat_valid_reg[0] || beat_valid_reg[1];
  assign out_rd_slot  = {1'b0, beat_valid_reg[0] ? beat_entry_reg[0] : beat_entry_reg[1]};
  assign out_rd_beat  = !beat_valid_reg[0];

  wire [`HYL_ENTRY_W-1:0] flit_entry = beat_valid_reg[1] ? beat_entry_reg[1] : beat_entry_reg[2];
  wire flit_beat = !beat_valid_reg[1];
  wire [1:0] flit_grant = out_rd_err ? `HYL_GRANT_NONE : ent_grant[flit_entry*2+:2];
  assign m_ddat_valid = out_rd_data_valid;
  assign m_ddat_flit = {
    out_rd_data,
    flit_beat,
    out_rd_err,
    flit_grant,
    flit_entry,
    SLICE_ID,
    ent_txid[flit_entry*`HYL_TXID_W+:`HYL_TXID_W]
  };

  // Responses: WbAck after a slot's commit, lowest core first, and Comp for
  // a granted Upgrade
  reg [`HYL_NUM_CORES-1:0] wback_reg;
  reg [`HYL_NUM_CORES-1:0] wback_next;
  wire [NUM_ENT-1:0] wback_first = lowest_of({{(NUM_ENT - `HYL_NUM_CORES) {1'b0}}, wback_reg});
  wire [`HYL_ENTRY_W-1:0] wback_entry = entry_of(wback_first);
  wire unused_wback_high = &{1'b0, wback_first[NUM_ENT-1:`HYL_NUM_CORES]};
  wire [NUM_ENT-1:0] comp_first = first_after(ent_comp_pend, comp_last_reg);
  wire [`HYL_ENTRY_W-1:0] comp_entry = entry_of(comp_first);
  wire wback_any = |wback_reg;
  wire comp_any = |ent_comp_pend;

  // The choice is held until the fabric takes it, so the flit stays stable
  reg drsp_held_reg;
  reg drsp_held_wback_reg;
  reg [`HYL_ENTRY_W-1:0] drsp_held_index_reg;
  wire drsp_wback = drsp_held_reg ? drsp_held_wback_reg : wback_any;
  wire [`HYL_ENTRY_W-1:0] drsp_index = drsp_held_reg ? drsp_held_index_reg :
      (wback_any ? wback_entry : comp_entry);
  assign m_drsp_valid = drsp_held_reg || wback_any || comp_any;

  // Entry of a Comp, IoReady or IoDone
  reg [NUM_ENT-1:0] drsp_hot;
  reg [`HYL_AGENT_W-1:0] drsp_agent;
  reg [`HYL_TXID_W-1:0] drsp_txid;
  reg drsp_io;
  reg drsp_io_ended;
  always @(*) begin
    drsp_agent    = {`HYL_AGENT_W{1'b0}};
    drsp_txid     = {`HYL_TXID_W{1'b0}};
    drsp_io       = 1'b0;
    drsp_io_ended = 1'b0;
    for (i = 0; i < NUM_ENT; i = i + 1) begin
      drsp_hot[i] = drsp_held_reg ? (drsp_held_index_reg == i[`HYL_ENTRY_W-1:0]) : comp_first[i];
      if (drsp_hot[i]) begin
        drsp_agent    = drsp_agent | ent_agent[i*`HYL_AGENT_W+:`HYL_AGENT_W];
        drsp_txid     = drsp_txid | ent_txid[i*`HYL_TXID_W+:`HYL_TXID_W];
        drsp_io       = drsp_io | ent_io[i];
        drsp_io_ended = drsp_io_ended | ent_io_ended[i];
      end
    end
  end
  // Comp answers an Upgrade, IoReady and IoDone an I/O write
  wire [1:0] drsp_op = !drsp_io ? `HYL_DRSP_COMP :
      drsp_io_ended ? `HYL_DRSP_IO_DONE : `HYL_DRSP_IO_READY;
  wire drsp_send = m_drsp_valid && m_drsp_ready;
  assign comp_sent = drsp_hot & {NUM_ENT{drsp_send && !drsp_wback}};
  assign m_drsp_flit = drsp_wback ? {
    {1'b0, drsp_index[`HYL_CORE_W-1:0]},
    1'b0,
    {`HYL_ENTRY_W{1'b0}},
    SLICE_ID,
    {`HYL_TXID_W{1'b0}},
      `HYL_DRSP_WB_ACK
      } : {drsp_agent, 1'b0, drsp_index, SLICE_ID, drsp_txid, drsp_op};

  always @(*) begin
    wback_next = wback_reg;
    if (drsp_send && drsp_wback) begin
      wback_next[drsp_index[`HYL_CORE_W-1:0]] = 1'b0;
    end
    if (slot_commit) begin
      wback_next[slot_commit_core] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      drsp_held_reg <= 1'b0;
    end else begin
      drsp_held_reg <= m_drsp_valid && !m_drsp_ready;
    end
    drsp_held_wback_reg <= drsp_wback;
    drsp_held_index_reg <= drsp_index;
  end

  always @(posedge clk) begin
    if (rst) begin
      wback_reg     <= {`HYL_NUM_CORES{1'b0}};
      comp_last_reg <= {`HYL_ENTRY_W{1'b0}};
    end else begin
      wback_reg <= wback_next;
      if (drsp_send && !drsp_wback) begin
        comp_last_reg <= drsp_index;
      end
    end
  end

endmodule
