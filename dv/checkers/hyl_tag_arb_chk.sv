// Bound checker for hyl_tag_arb
`include "hyl_defs.vh"

module hyl_tag_arb_chk #(
    parameter int NUM_REQ = 40,
    parameter int SET_W = `HYL_SET_W,
    parameter int WAIT_BOUND = 512
) (
    input logic                           clk,
    input logic                           rst,
    input logic [            NUM_REQ-1:0] req_want,
    input logic [          2*NUM_REQ-1:0] req_class,
    input logic [`HYL_DUSE_W*NUM_REQ-1:0] req_duse,
    input logic                           scan_want,
    input logic [              SET_W-1:0] scan_set,
    input logic                           scan_ready,
    input logic                           s1_valid,
    input logic [              SET_W-1:0] s1_set,
    input logic                           s2_valid,
    input logic [              SET_W-1:0] s2_set,
    input logic                           cand_valid,
    input logic [              SET_W-1:0] cand_set,
    input logic [        `HYL_DUSE_W-1:0] cand_use,
    input logic [                    1:0] cand_class,
    input logic [          3*NUM_REQ-1:0] rr_mask,
    input logic                           grant_valid,
    input logic [            NUM_REQ-1:0] grant,
    input logic [          `HYL_ID_W-1:0] grant_id,
    input logic                           grant_scan
);

  localparam logic [`HYL_DUSE_W-1:0] DUSE_READ = `HYL_DUSE_READ;
  localparam logic [`HYL_DUSE_W-1:0] DUSE_WRITE = `HYL_DUSE_WRITE;

  // Pass now in decide, which is in the write stage when the candidate is in S1
  logic             d_valid_reg;
  logic [SET_W-1:0] d_set_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      d_valid_reg <= 1'b0;
    end else begin
      d_valid_reg <= s2_valid;
    end
    d_set_reg <= s2_set;
  end

  // Same-set rule: the candidate shares its set with none of the passes it
  // would follow into S1
  a_cand_same_set :
  assert property (@(posedge clk) disable iff (rst)
      cand_valid |-> !(s1_valid && (s1_set == cand_set)) && !(s2_valid && (s2_set == cand_set)) &&
      !(d_valid_reg && (d_set_reg == cand_set)))
  else $error("hyl_tag_arb: candidate on set %0h while a pass on it is in flight", cand_set);

  // Tag bank: the pass now in decide writes its bank while the granted pass
  // reads in S1
  a_tag_bank :
  assert property (@(posedge clk) disable iff (rst)
      grant_valid |-> !(d_valid_reg && (d_set_reg[1:0] == cand_set[1:0])))
  else $error("hyl_tag_arb: grant into tag bank %0d, written in the next cycle", cand_set[1:0]);

  // Data banks, modelled from the grants alone. A read granted now is
  // commanded in three cycles and a write in four, and each holds its bank
  // for the two cycles after its command.
  logic [7:0] busy_reg  [4];
  logic [7:0] read_reg;
  logic [7:0] write_reg;
  wire        grant_read = grant_valid && (cand_use == DUSE_READ);
  wire        grant_write = grant_valid && (cand_use == DUSE_WRITE);
  wire  [1:0] grant_bank = cand_set[1:0];
  wire  [7:0] grant_busy = grant_read ? 8'b0011_0000 : grant_write ? 8'b0110_0000 : 8'd0;

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int b = 0; b < 4; b++) busy_reg[b] <= '0;
      read_reg  <= '0;
      write_reg <= '0;
    end else begin
      for (int b = 0; b < 4; b++) begin
        busy_reg[b] <= (busy_reg[b] | ((grant_bank == 2'(b)) ? grant_busy : 8'd0)) >> 1;
      end
      read_reg  <= (read_reg | (grant_read ? 8'b0000_1000 : 8'd0)) >> 1;
      write_reg <= (write_reg | (grant_write ? 8'b0001_0000 : 8'd0)) >> 1;
    end
  end

  a_data_bank_free :
  assert property (@(posedge clk) disable iff (rst) (busy_reg[grant_bank] & grant_busy) == '0)
  else $error("hyl_tag_arb: grant uses data bank %0d while it is reserved", grant_bank);

  a_read_apart :
  assert property (@(posedge clk) disable iff (rst) grant_read |-> !read_reg[2] && !read_reg[4])
  else $error("hyl_tag_arb: data read commanded next to another");

  a_write_apart :
  assert property (@(posedge clk) disable iff (rst) grant_write |-> !write_reg[3] && !write_reg[5])
  else $error("hyl_tag_arb: data write commanded next to another");

  // Grants go to candidates whose requester still wants the pass, with the
  // data use it was picked with
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (rst) $onehot0({grant, scan_ready}))
  else $error("hyl_tag_arb: grant %h with scan grant %b", grant, scan_ready);

  a_grant_valid :
  assert property (@(posedge clk) disable iff (rst) grant_valid == ((|grant) || scan_ready))
  else $error("hyl_tag_arb: grant valid %b with grant %h", grant_valid, grant);

  a_grant_candidate :
  assert property (@(posedge clk) disable iff (rst) grant_valid |-> cand_valid)
  else $error("hyl_tag_arb: grant without a candidate");

  a_grant_wanted :
  assert property (@(posedge clk) disable iff (rst)
      grant_valid && !grant_scan |-> req_want[grant_id] &&
      (req_duse[grant_id*`HYL_DUSE_W+:`HYL_DUSE_W] == cand_use) && grant[grant_id])
  else $error("hyl_tag_arb: grant to requester %0d, which does not want it", grant_id);

  a_scan_wanted :
  assert property (@(posedge clk) disable iff (rst)
      scan_ready |-> grant_scan && scan_want && (scan_set == cand_set))
  else $error("hyl_tag_arb: scan granted on set %0h, walker offers %0h", cand_set, scan_set);

  // Round-robin pointers move only on a grant of their class, and then to
  // just past the granted requester
  logic [NUM_REQ-1:0] above;
  always_comb begin
    for (int r = 0; r < NUM_REQ; r++) above[r] = r > int'(grant_id);
  end

  // The grant of each class is a vector outside the loop, because Verilator
  // samples a wire declared inside a generate loop under $past from its
  // first copy only
  logic [2:0] class_granted;
  always_comb begin
    for (int c = 0; c < 3; c++) class_granted[c] = grant_valid && !grant_scan && (cand_class == 2'(c));
  end

  for (genvar c = 0; c < 3; c++) begin : g_pointer
    a_pointer_still :
    assert property (@(posedge clk) disable iff (rst)
        !class_granted[c] |=> $stable(rr_mask[c*NUM_REQ+:NUM_REQ]))
    else $error("hyl_tag_arb: class %0d pointer moved without a grant", c);

    a_pointer_moves :
    assert property (@(posedge clk) disable iff (rst)
        class_granted[c] |=> rr_mask[c*NUM_REQ+:NUM_REQ] == $past(above))
    else $error("hyl_tag_arb: class %0d pointer not just past requester %0d", c, $past(grant_id));
  end

  // Bounded wait. A completion or writeback that wants a pass without a break
  // is granted within WAIT_BOUND cycles. If each of the other 39 requesters
  // goes ahead of it once in a turn of its pointer, and each of their passes
  // keeps its banks reserved for at most eight cycles, it waits 312 cycles,
  // so we allow 512. This is a check and not a proof, because a contrived
  // stream of passes could keep one bank reserved for longer, but it catches
  // a requester that is refused or skipped over and over.
  logic [NUM_REQ-1:0] overdue;

  for (genvar r = 0; r < NUM_REQ; r++) begin : g_wait
    wire reserved_share = req_want[r] && (req_class[2*r+:2] <= 2'd1);
    int  waited;

    always_ff @(posedge clk) begin
      if (rst || !reserved_share || grant[r]) begin
        waited <= 0;
      end else begin
        waited <= waited + 1;
      end
    end

    assign overdue[r] = waited >= WAIT_BOUND;
  end

  a_reserved_share :
  assert property (@(posedge clk) disable iff (rst) overdue == '0)
  else $error("hyl_tag_arb: requesters %h waited %0d cycles for a pass", overdue, WAIT_BOUND);

endmodule

bind hyl_tag_arb hyl_tag_arb_chk #(
    .NUM_REQ(NUM_REQ),
    .SET_W  (SET_W)
) u_hyl_tag_arb_chk (
    .clk        (clk),
    .rst        (rst),
    .req_want   (req_want),
    .req_class  (req_class),
    .req_duse   (req_duse),
    .scan_want  (scan_want),
    .scan_set   (scan_set),
    .scan_ready (scan_ready),
    .s1_valid   (s1_valid),
    .s1_set     (s1_set),
    .s2_valid   (s2_valid),
    .s2_set     (s2_set),
    .cand_valid (cand_valid_reg),
    .cand_set   (cand_set_reg),
    .cand_use   (cand_use_reg),
    .cand_class (cand_class_reg),
    .rr_mask    ({rr_mask_reg[2], rr_mask_reg[1], rr_mask_reg[0]}),
    .grant_valid(grant_valid),
    .grant      (grant),
    .grant_id   (grant_id),
    .grant_scan (grant_scan)
);
