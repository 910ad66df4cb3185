`include "hyl_defs.vh"

// Pass arbitration in two cycles. In the pre-select cycle each class picks a
// requester round-robin from registered state, skipping any whose set or
// banks are taken by the held candidate or the passes in S1 and S2, and the
// winner goes into the candidate register. In the grant cycle the candidate
// enters S1 unless its requester has stopped wanting the pass, and only then
// does its class pointer move and its data bank get reserved.
module hyl_tag_arb #(
    parameter NUM_REQ = 40,
    parameter SET_W   = `HYL_SET_W
) (
    input wire clk,
    input wire rst,
    input wire enable,

    input wire [            NUM_REQ-1:0] req_want,
    input wire [          2*NUM_REQ-1:0] req_class,
    input wire [`HYL_DUSE_W*NUM_REQ-1:0] req_duse,
    input wire [      SET_W*NUM_REQ-1:0] req_set,

    // Maintenance scan
    input  wire             scan_want,
    input  wire [SET_W-1:0] scan_set,
    output wire             scan_ready,

    // Passes in S1 and S2
    input wire             s1_valid,
    input wire [SET_W-1:0] s1_set,
    input wire             s2_valid,
    input wire [SET_W-1:0] s2_set,

    // Wake events
    input wire             rel_valid,
    input wire [SET_W-1:0] rel_set,
    input wire             mask_update,

    output wire                 grant_valid,
    output wire [  NUM_REQ-1:0] grant,
    output wire [`HYL_ID_W-1:0] grant_id,
    output wire                 grant_scan,
    output wire                 grant_evt,

    // A data array write is commanded three cycles from now
    output wire write_in_3
);

  localparam RES_W = 8;
  localparam [`HYL_ID_W-1:0] SCAN_ID = NUM_REQ;

  // Data bank reservations: bit k is the bank busy k cycles from now. The
  // registers lag a cycle and leave out the pass granted last cycle, which is
  // held beside them and merged on use, to keep the grant off their inputs.
  reg [RES_W-1:0] bank_res_reg[0:3];
  reg [RES_W-1:0] bank_res_next[0:3];
  reg [RES_W-1:0] write_res_reg;
  reg [RES_W-1:0] write_res_next;
  reg [RES_W-1:0] read_res_reg;
  reg [RES_W-1:0] read_res_next;

  localparam [RES_W-1:0] READ_BUSY = 8'b0011_0000;
  localparam [RES_W-1:0] WRITE_BUSY = 8'b0110_0000;
  localparam [RES_W-1:0] WRITE_CMD = 8'b0001_0000;
  localparam [RES_W-1:0] READ_CMD = 8'b0000_1000;

  integer req;
  integer bank;

  // Candidate
  reg cand_valid_reg;
  reg [`HYL_ID_W-1:0] cand_index_reg;
  reg [SET_W-1:0] cand_set_reg;
  reg [`HYL_DUSE_W-1:0] cand_use_reg;
  reg [1:0] cand_class_reg;

  wire [1:0] cand_bank = cand_set_reg[1:0];
  wire cand_read = cand_valid_reg && (cand_use_reg == `HYL_DUSE_READ);
  wire cand_write = cand_valid_reg && (cand_use_reg == `HYL_DUSE_WRITE);

  // Last cycle's grant
  reg last_read_reg;
  reg last_write_reg;
  reg [1:0] last_bank_reg;

  // Reservations as of now
  reg [RES_W-1:0] bank_res_now[0:3];
  wire [RES_W-1:0] write_res_now = write_res_reg |
      (last_write_reg ? (WRITE_CMD >> 1) : {RES_W{1'b0}});
  wire [RES_W-1:0] read_res_now = read_res_reg | (last_read_reg ? (READ_CMD >> 1) : {RES_W{1'b0}});
  always @(*) begin
    for (bank = 0; bank < 4; bank = bank + 1) begin
      bank_res_now[bank] = bank_res_reg[bank];
      if (last_bank_reg == bank[1:0]) begin
        if (last_read_reg) begin
          bank_res_now[bank] = bank_res_now[bank] | (READ_BUSY >> 1);
        end
        if (last_write_reg) begin
          bank_res_now[bank] = bank_res_now[bank] | (WRITE_BUSY >> 1);
        end
      end
    end
  end

  // Bank rules of a pick. The held candidate counts as granted now, and the
  // pick itself is granted a cycle later at the earliest, so every check bit
  // sits one place higher than at the grant. A pick enters S1 two cycles from
  // now, when the pass now in S2 writes its tag bank.
  reg [RES_W-1:0] bank_res_ahead[0:3];
  wire read_cmd_ahead = read_res_now[3] || cand_read;
  wire write_cmd_ahead = write_res_now[4] || cand_write;
  reg [3:0] read_blocked;
  reg [3:0] write_blocked;
  reg [3:0] tag_blocked;

  always @(*) begin
    for (bank = 0; bank < 4; bank = bank + 1) begin
      bank_res_ahead[bank] = bank_res_now[bank];
      if (cand_bank == bank[1:0]) begin
        if (cand_read) begin
          bank_res_ahead[bank] = bank_res_ahead[bank] | READ_BUSY;
        end
        if (cand_write) begin
          bank_res_ahead[bank] = bank_res_ahead[bank] | WRITE_BUSY;
        end
      end
      // Commands of one kind also keep a cycle apart, because each moves its
      // two beats through one buffer port in consecutive cycles
      read_blocked[bank] = ((bank_res_ahead[bank] & (READ_BUSY << 1)) != {RES_W{1'b0}}) ||
          read_cmd_ahead;
      write_blocked[bank] = ((bank_res_ahead[bank] & (WRITE_BUSY << 1)) != {RES_W{1'b0}}) ||
          write_cmd_ahead;
      tag_blocked[bank] = s2_valid && (s2_set[1:0] == bank[1:0]);
    end
  end

  // Same-set rule. A pick reaches S1 two cycles from now, when the held
  // candidate and the passes now in S1 and S2 are in S2, decide and write.
  wire [NUM_REQ-1:0] eligible;

  genvar r;
  generate
    for (r = 0; r < NUM_REQ; r = r + 1) begin : g_req
      wire [SET_W-1:0] set = req_set[r*SET_W+:SET_W];
      wire [1:0] req_bank = set[1:0];
      wire [`HYL_DUSE_W-1:0] use_kind = req_duse[r*`HYL_DUSE_W+:`HYL_DUSE_W];

      wire same_set = (cand_valid_reg && (cand_set_reg == set)) || (s1_valid && (s1_set == set)) ||
          (s2_valid && (s2_set == set));
      wire data_busy = ((use_kind == `HYL_DUSE_READ) && read_blocked[req_bank]) ||
          ((use_kind == `HYL_DUSE_WRITE) && write_blocked[req_bank]);
      assign eligible[r] = enable && req_want[r] && !same_set && !tag_blocked[req_bank] && !data_busy;
    end
  endgenerate

  // Scans obey the same-set and tag-bank rules only
  wire scan_eligible = enable && scan_want && !tag_blocked[scan_set[1:0]] &&
      !(cand_valid_reg && (cand_set_reg == scan_set)) && !(s1_valid && (s1_set == scan_set)) &&
      !(s2_valid && (s2_set == scan_set));

  // Classes by priority
  reg [NUM_REQ-1:0] class_req[0:2];
  reg [NUM_REQ-1:0] senior_req;
  always @(*) begin
    for (req = 0; req < NUM_REQ; req = req + 1) begin
      class_req[0][req] = eligible[req] && (req_class[2*req+:2] == 2'd0);
      class_req[1][req] = eligible[req] && (req_class[2*req+:2] == 2'd1);
      class_req[2][req] = eligible[req] && (req_class[2*req+:2] == 2'd2);
      senior_req[req]   = eligible[req] && (req_class[2*req+:2] == 2'd3);
    end
  end

  wire senior_any = |senior_req;
  wire [NUM_REQ-1:0] request_req = senior_any ? senior_req : class_req[2];

  // Round robin per class. A pointer register is a thermometer mask of the
  // requesters that rank first, and it moves only when a grant is taken.
  function [NUM_REQ-1:0] above_lowest;
    input [NUM_REQ-1:0] bits;
    integer span;
    begin
      above_lowest = bits << 1;
      for (span = 1; span < NUM_REQ; span = span * 2) begin
        above_lowest = above_lowest | (above_lowest << span);
      end
    end
  endfunction

  reg [NUM_REQ-1:0] rr_mask_reg[0:2];
  wire [NUM_REQ-1:0] class_pick[0:2];
  wire [2:0] class_any;
  wire [2:0] class_take;

  genvar c;
  generate
    for (c = 0; c < 3; c = c + 1) begin : g_class
      wire [NUM_REQ-1:0] rr_req = (c == 2) ? request_req : class_req[c];
      wire [NUM_REQ-1:0] masked_req = rr_req & rr_mask_reg[c];
      assign class_any[c] = |rr_req;
      assign class_pick[c] = (|masked_req) ? (masked_req & ~above_lowest(masked_req)) :
          (rr_req & ~above_lowest(rr_req));
    end
  endgenerate

  // A read can be commanded only every other cycle, so a writeback pass lets
  // an eligible read go first and takes the cycle after it. It yields at most
  // once before it is picked, which keeps its reserved share.
  reg [NUM_REQ-1:0] read_req;
  always @(*) begin
    for (req = 0; req < NUM_REQ; req = req + 1) begin
      read_req[req] = request_req[req] &&
          (req_duse[req*`HYL_DUSE_W+:`HYL_DUSE_W] == `HYL_DUSE_READ);
    end
  end

  // Scan share. Once a scan has waited 16 cycles, requests are held back
  // until it is picked, even in cycles in which its own set or tag bank
  // keeps it out, so that it cannot be overtaken for ever. Completions and
  // writebacks still go first.
  localparam [3:0] SCAN_PATIENCE = 4'd15;
  reg [3:0] scan_wait_reg;
  wire scan_urgent = scan_want && (scan_wait_reg == SCAN_PATIENCE);

  reg yielded_reg;
  wire evict_yield = !yielded_reg && (|read_req) && !scan_urgent;

  // The pre-select winners keep the names of the one-cycle arbiter
  // (class_take, scan_grant), which the tracker testbench probes
  assign class_take[0] = class_any[0];
  assign class_take[1] = class_any[1] && !class_any[0] && !evict_yield;
  assign class_take[2] = class_any[2] && !class_any[0] && !class_take[1] && !scan_urgent;
  wire scan_grant = scan_eligible && !class_any[0] && !class_any[1] &&
      (scan_urgent || !class_any[2]);

  always @(posedge clk) begin
    if (rst) begin
      yielded_reg <= 1'b0;
    end else if (class_take[1]) begin
      yielded_reg <= 1'b0;
    end else if (class_any[1] && !class_any[0]) begin
      yielded_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      scan_wait_reg <= 4'd0;
    end else if (scan_grant) begin
      scan_wait_reg <= 4'd0;
    end else if (scan_want && !scan_urgent) begin
      scan_wait_reg <= scan_wait_reg + 1'b1;
    end
  end

  // Pick's index, set and data use. The pick is one-hot, so every field is an
  // OR over the requesters, one reduction per bit, and no priority chain
  // forms.
  wire [NUM_REQ-1:0] pick = ({NUM_REQ{class_take[0]}} & class_pick[0]) |
      ({NUM_REQ{class_take[1]}} & class_pick[1]) | ({NUM_REQ{class_take[2]}} & class_pick[2]);
  wire pick_valid = (|class_take) || scan_grant;

  wire [`HYL_ID_W-1:0] pick_index;
  wire [SET_W-1:0] pick_set;
  wire [`HYL_DUSE_W-1:0] pick_use;
  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < `HYL_ID_W; bit_index = bit_index + 1) begin : g_id_bit
      wire [NUM_REQ-1:0] has_bit;
      for (r = 0; r < NUM_REQ; r = r + 1) begin : g_source
        localparam [`HYL_ID_W-1:0] ID = r;
        assign has_bit[r] = ID[bit_index];
      end
      assign pick_index[bit_index] = (|(pick & has_bit)) || (scan_grant && SCAN_ID[bit_index]);
    end

    for (bit_index = 0; bit_index < SET_W; bit_index = bit_index + 1) begin : g_set_bit
      wire [NUM_REQ-1:0] column;
      for (r = 0; r < NUM_REQ; r = r + 1) begin : g_source
        assign column[r] = req_set[r*SET_W+bit_index];
      end
      assign pick_set[bit_index] = (|(pick & column)) || (scan_grant && scan_set[bit_index]);
    end

    for (bit_index = 0; bit_index < `HYL_DUSE_W; bit_index = bit_index + 1) begin : g_use_bit
      wire [NUM_REQ-1:0] column;
      for (r = 0; r < NUM_REQ; r = r + 1) begin : g_source
        assign column[r] = req_duse[r*`HYL_DUSE_W+bit_index];
      end
      assign pick_use[bit_index] = |(pick & column);
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      cand_valid_reg <= 1'b0;
    end else begin
      cand_valid_reg <= pick_valid;
    end
  end

  always @(posedge clk) begin
    cand_index_reg <= pick_index;
    cand_set_reg   <= pick_set;
    cand_use_reg   <= pick_use;
    cand_class_reg <= {class_take[2], class_take[1]};
  end

  // Grant. The candidate's want and data use are read through the decode of
  // its index. A data use that changed since the pick was checked against
  // other banks and reservations, so that candidate is refused as well.
  wire cand_scan = cand_index_reg == SCAN_ID;
  wire [NUM_REQ-1:0] cand_hot;
  wire [`HYL_DUSE_W-1:0] cand_use_now;

  generate
    for (r = 0; r < NUM_REQ; r = r + 1) begin : g_cand
      localparam [`HYL_ID_W-1:0] ID = r;
      assign cand_hot[r] = cand_index_reg == ID;
    end

    for (bit_index = 0; bit_index < `HYL_DUSE_W; bit_index = bit_index + 1) begin : g_use_now_bit
      wire [NUM_REQ-1:0] column;
      for (r = 0; r < NUM_REQ; r = r + 1) begin : g_source
        assign column[r] = req_duse[r*`HYL_DUSE_W+bit_index];
      end
      assign cand_use_now[bit_index] = |(cand_hot & column);
    end
  endgenerate

  wire cand_wants = |(cand_hot & req_want);
  wire req_taken = cand_wants && (cand_use_now == cand_use_reg);

  assign scan_ready = cand_valid_reg && cand_scan && scan_want;
  assign grant_valid = cand_valid_reg && (req_taken || (cand_scan && scan_want));
  assign grant = cand_hot & {NUM_REQ{grant_valid}};
  assign grant_id = cand_index_reg;
  assign grant_scan = cand_scan;

  // The candidate counts as a pass in flight for wake-up
  assign grant_evt = mask_update || (rel_valid && (rel_set == cand_set_reg));

  // Pointers move past the granted requester
  wire [NUM_REQ-1:0] cand_above = above_lowest(cand_hot);

  generate
    for (c = 0; c < 3; c = c + 1) begin : g_pointer
      localparam [1:0] CLASS = c;
      always @(posedge clk) begin
        if (rst) begin
          rr_mask_reg[c] <= {NUM_REQ{1'b1}};
        end else if (grant_valid && !cand_scan && (cand_class_reg == CLASS)) begin
          rr_mask_reg[c] <= cand_above;
        end
      end
    end
  endgenerate

  // Reservations of the granted pass
  always @(*) begin
    for (bank = 0; bank < 4; bank = bank + 1) begin
      bank_res_next[bank] = bank_res_now[bank] >> 1;
    end
    write_res_next = write_res_now >> 1;
    read_res_next  = read_res_now >> 1;
  end

  always @(posedge clk) begin
    if (rst) begin
      for (bank = 0; bank < 4; bank = bank + 1) begin
        bank_res_reg[bank] <= {RES_W{1'b0}};
      end
      write_res_reg  <= {RES_W{1'b0}};
      read_res_reg   <= {RES_W{1'b0}};
      last_read_reg  <= 1'b0;
      last_write_reg <= 1'b0;
      last_bank_reg  <= 2'd0;
    end else begin
      for (bank = 0; bank < 4; bank = bank + 1) begin
        bank_res_reg[bank] <= bank_res_next[bank];
      end
      write_res_reg  <= write_res_next;
      read_res_reg   <= read_res_next;
      last_read_reg  <= grant_valid && (cand_use_reg == `HYL_DUSE_READ);
      last_write_reg <= grant_valid && (cand_use_reg == `HYL_DUSE_WRITE);
      last_bank_reg  <= cand_bank;
    end
  end

  assign write_in_3 = write_res_now[3];

endmodule
