`include "hyl_defs.vh"

// Pass arbitration. One pass enters per cycle, completions first, then
// writebacks, then requests, round-robin within a class, and requests of the
// older generation (class 3) before the others. A requester is skipped while a
// pass on its set is in flight, while its tag bank is taken by the write stage
// of the pass now in decide, or while its data bank is reserved in the cycles
// it would need. A read is commanded from decide (three cycles after
// arbitration) and a write from the write stage (four cycles after), and each
// holds its bank for the two cycles after its command. The maintenance
// walker's scans (pass ID NUM_REQ) use no data bank and come last, except that
// a scan that has waited 16 cycles goes ahead of the request classes.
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
    input wire [      SET_W*NUM_REQ-1:0] req_set_next,

    // Maintenance scan
    input  wire             scan_want,
    input  wire [SET_W-1:0] scan_set,
    output wire             scan_grant,

    // Sets in flight (S1, S2, decide, write) and the decide stage's bank
    input wire [        3:0] flight_valid,
    input wire [4*SET_W-1:0] flight_set,
    input wire               decide_valid,
    input wire [        1:0] decide_bank,

    output wire                 grant_valid,
    output wire [  NUM_REQ-1:0] grant,
    output wire [`HYL_ID_W-1:0] grant_id,

    // A data array write is commanded three cycles from now
    output wire write_in_3
);

  localparam RES_W = 8;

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

  wire [NUM_REQ-1:0] eligible;
  integer req;
  integer bank;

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

  // Same-set rule, one cycle ahead. Next cycle the passes now in S1, S2 and
  // decide sit in S2, decide and write. Each requester compares its next set
  // with those three and keeps the result in one flop. The pass now in S1
  // was granted last cycle, and its set is compared directly, because a
  // compare with the set being granted would put the whole grant in front of
  // the blocked flops.
  wire [NUM_REQ-1:0] blocked_next;
  reg  [NUM_REQ-1:0] blocked_reg;
  wire [  SET_W-1:0] s1_set = flight_set[SET_W-1:0];

  always @(posedge clk) begin
    if (rst) begin
      blocked_reg <= {NUM_REQ{1'b0}};
    end else begin
      blocked_reg <= blocked_next;
    end
  end

  genvar r;
  genvar f;
  generate
    for (r = 0; r < NUM_REQ; r = r + 1) begin : g_req
      wire [SET_W-1:0] set = req_set[r*SET_W+:SET_W];
      wire [SET_W-1:0] set_next = req_set_next[r*SET_W+:SET_W];
      wire [1:0] req_bank = set[1:0];
      wire [`HYL_DUSE_W-1:0] use_kind = req_duse[r*`HYL_DUSE_W+:`HYL_DUSE_W];
      wire [2:0] ahead_match;
      for (f = 0; f < 3; f = f + 1) begin : g_ahead
        assign ahead_match[f] = flight_valid[f] && (flight_set[f*SET_W+:SET_W] == set_next);
      end
      assign blocked_next[r] = |ahead_match;
      wire s1_match = flight_valid[0] && (s1_set == set);

      wire tag_bank_busy = decide_valid && (decide_bank == req_bank);
      // Commands of one kind also keep a cycle apart, because each moves its
      // two beats through one buffer port in consecutive cycles
      wire command_busy = ((use_kind == `HYL_DUSE_READ) && read_res_now[2]) ||
          ((use_kind == `HYL_DUSE_WRITE) && write_res_now[3]);
      wire data_bank_busy = ((use_kind == `HYL_DUSE_READ) &&
          ((bank_res_now[req_bank] & READ_BUSY) != {RES_W{1'b0}})) ||
          ((use_kind == `HYL_DUSE_WRITE) &&
          ((bank_res_now[req_bank] & WRITE_BUSY) != {RES_W{1'b0}}));
      assign eligible[r] = enable && req_want[r] && !blocked_reg[r] && !s1_match &&
          !tag_bank_busy && !data_bank_busy && !command_busy;
    end
  endgenerate

  // Scans obey the same-set and tag-bank rules only. The walker's set is not
  // known a cycle ahead, so the scan compares with the sets in flight now.
  wire [3:0] scan_set_match;
  generate
    for (f = 0; f < 4; f = f + 1) begin : g_scan_flight
      assign scan_set_match[f] = flight_valid[f] && (flight_set[f*SET_W+:SET_W] == scan_set);
    end
  endgenerate
  wire scan_eligible = enable && scan_want && !(|scan_set_match) &&
      !(decide_valid && (decide_bank == scan_set[1:0]));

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

  wire [NUM_REQ-1:0] class_grant[0:2];
  wire [2:0] class_any;
  wire [2:0] class_take;

  genvar c;
  generate
    for (c = 0; c < 3; c = c + 1) begin : g_class
      wire [NUM_REQ-1:0] rr_req = (c == 2) ? request_req : class_req[c];
      assign class_any[c] = |rr_req;
      hyl_rr_arb #(
          .N(NUM_REQ)
      ) u_rr (
          .clk    (clk),
          .rst    (rst),
          .req    (rr_req),
          .advance(class_take[c]),
          .grant  (class_grant[c])
      );
    end
  endgenerate

  // A read can be commanded only every other cycle, so a writeback pass lets
  // an eligible read go first and takes the cycle after it. It yields at most
  // once before it is granted, which keeps its reserved share.
  reg [NUM_REQ-1:0] read_req;
  always @(*) begin
    for (req = 0; req < NUM_REQ; req = req + 1) begin
      read_req[req] = request_req[req] &&
          (req_duse[req*`HYL_DUSE_W+:`HYL_DUSE_W] == `HYL_DUSE_READ);
    end
  end

  // Scan share. Once a scan has waited 16 cycles, requests are held back
  // until it has its pass, even in cycles in which its own set or tag bank
  // keeps it out, so that it cannot be overtaken for ever. Completions and
  // writebacks still go first.
  localparam [3:0] SCAN_PATIENCE = 4'd15;
  reg [3:0] scan_wait_reg;
  wire scan_urgent = scan_want && (scan_wait_reg == SCAN_PATIENCE);

  reg yielded_reg;
  wire evict_yield = !yielded_reg && (|read_req) && !scan_urgent;

  assign class_take[0] = class_any[0];
  assign class_take[1] = class_any[1] && !class_any[0] && !evict_yield;
  assign class_take[2] = class_any[2] && !class_any[0] && !class_take[1] && !scan_urgent;

  always @(posedge clk) begin
    if (rst) begin
      yielded_reg <= 1'b0;
    end else if (class_take[1]) begin
      yielded_reg <= 1'b0;
    end else if (class_any[1] && !class_any[0]) begin
      yielded_reg <= 1'b1;
    end
  end

  assign grant = class_take[0] ? class_grant[0] : class_take[1] ? class_grant[1] :
      class_take[2] ? class_grant[2] : {NUM_REQ{1'b0}};
  assign scan_grant = scan_eligible && !class_any[0] && !class_any[1] &&
      (scan_urgent || !class_any[2]);
  assign grant_valid = (|class_take) || scan_grant;

  always @(posedge clk) begin
    if (rst) begin
      scan_wait_reg <= 4'd0;
    end else if (scan_grant) begin
      scan_wait_reg <= 4'd0;
    end else if (scan_want && !scan_urgent) begin
      scan_wait_reg <= scan_wait_reg + 1'b1;
    end
  end

  // Granted pass's ID, bank and data use. The grant is one-hot, so every field
  // is an OR over the requesters, one reduction per bit, and no priority
  // chain forms. A scan's grant leaves the requester grant all zero.
  localparam [`HYL_ID_W-1:0] SCAN_ID = NUM_REQ;

  wire [            1:0] grant_bank;
  wire [`HYL_DUSE_W-1:0] grant_use;
  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < `HYL_ID_W; bit_index = bit_index + 1) begin : g_id_bit
      wire [NUM_REQ-1:0] has_bit;
      for (r = 0; r < NUM_REQ; r = r + 1) begin : g_source
        localparam [`HYL_ID_W-1:0] ID = r;
        assign has_bit[r] = ID[bit_index];
      end
      assign grant_id[bit_index] = (|(grant & has_bit)) || (scan_grant && SCAN_ID[bit_index]);
    end

    for (bit_index = 0; bit_index < 2; bit_index = bit_index + 1) begin : g_bank_bit
      wire [NUM_REQ-1:0] column;
      for (r = 0; r < NUM_REQ; r = r + 1) begin : g_source
        assign column[r] = req_set[r*SET_W+bit_index];
      end
      assign grant_bank[bit_index] = |(grant & column);
    end

    for (bit_index = 0; bit_index < `HYL_DUSE_W; bit_index = bit_index + 1) begin : g_use_bit
      wire [NUM_REQ-1:0] column;
      for (r = 0; r < NUM_REQ; r = r + 1) begin : g_source
        assign column[r] = req_duse[r*`HYL_DUSE_W+bit_index];
      end
      assign grant_use[bit_index] = |(grant & column);
    end
  endgenerate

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
      last_read_reg  <= grant_valid && (grant_use == `HYL_DUSE_READ);
      last_write_reg <= grant_valid && (grant_use == `HYL_DUSE_WRITE);
      last_bank_reg  <= grant_bank;
    end
  end

  assign write_in_3 = write_res_now[3];

endmodule
