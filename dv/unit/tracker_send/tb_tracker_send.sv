// Unit test of the tracker's writeback send and cancel picks against a round-robin model
`include "hyl_defs.vh"

module tb_tracker_send;

  localparam int NUM_ENT = `HYL_ENTRIES;
  localparam int WB_W = `HYL_WB_W;
  localparam int CYCLES = 20000;

  logic clk = 1'b0;
  logic rst = 1'b1;

  always #5 clk = ~clk;

  logic [NUM_ENT-1:0] send_req;
  logic [NUM_ENT-1:0] cancel_req;
  logic [WB_W*NUM_ENT-1:0] wb_index;
  logic w_wb_drop;
  logic [WB_W-1:0] w_wb_index;

  wire wb_send_valid;
  wire [WB_W-1:0] wb_send_index;
  wire wb_cancel_valid;
  wire [WB_W-1:0] wb_cancel_index;
  wire [NUM_ENT-1:0] wb_req_ack;

  hyl_tracker_send dut (
      .clk              (clk),
      .rst              (rst),
      .ent_ddat_ready   ('0),
      .ent_comp_pend    ('0),
      .ent_send_req     (send_req),
      .ent_cancel_req   (cancel_req),
      .ent_io           ('0),
      .ent_io_ended     ('0),
      .ent_line         ('0),
      .ent_agent        ('0),
      .ent_txid         ('0),
      .ent_grant        ('0),
      .ent_wb_index     (wb_index),
      .arr_beat0        (1'b0),
      .arr_entry        ('0),
      .write_in_3       (1'b0),
      .deliver_last     (1'b0),
      .deliver_entry    ('0),
      .m_ddat_req       (),
      .m_ddat_go        (1'b0),
      .m_ddat_go_agent  ('0),
      .m_ddat_valid     (),
      .m_ddat_flit      (),
      .out_rd_valid     (),
      .out_rd_ready     (1'b1),
      .out_rd_slot      (),
      .out_rd_beat      (),
      .out_rd_data_valid(1'b0),
      .out_rd_data      ('0),
      .out_rd_err       (1'b0),
      .go_take          (),
      .go_first         (),
      .slot_commit      (1'b0),
      .slot_commit_core ('0),
      .m_drsp_valid     (),
      .m_drsp_ready     (1'b1),
      .m_drsp_flit      (),
      .comp_sent        (),
      .victim_valid     (1'b0),
      .victim_index     ('0),
      .victim_line      ('0),
      .w_wb_drop        (w_wb_drop),
      .w_wb_index       (w_wb_index),
      .wb_send_valid    (wb_send_valid),
      .wb_send_index    (wb_send_index),
      .wb_send_line     (),
      .wb_cancel_valid  (wb_cancel_valid),
      .wb_cancel_index  (wb_cancel_index),
      .wb_req_ack       (wb_req_ack),
      .read_push        (1'b0),
      .read_entry       ('0),
      .read_room        (),
      .rd_valid         (),
      .rd_ready         (1'b0),
      .rd_entry         (),
      .rd_line          ()
  );

  // First requester after the one served last, wrapping round
  function automatic int rr_pick(logic [NUM_ENT-1:0] want, int last);
    for (int k = 1; k <= NUM_ENT; k++) begin
      if (want[(last+k)%NUM_ENT]) return (last + k) % NUM_ENT;
    end
    return -1;
  endfunction

  function automatic int lowest(logic [NUM_ENT-1:0] want);
    for (int k = 0; k < NUM_ENT; k++) begin
      if (want[k]) return k;
    end
    return -1;
  endfunction

  int errors = 0;
  int send_last = 0;
  int cancel_last = 0;
  int sends = 0;
  int cancels = 0;
  int send_rotations = 0;
  int cancel_rotations = 0;
  logic [NUM_ENT-1:0] acked = '0;

  task automatic check_cycle(int cycle);
    logic [NUM_ENT-1:0] expect_ack = '0;
    int pick;

    if (wb_send_valid !== (|send_req)) begin
      $error("cycle %0d: wb_send_valid %0b with requests %h", cycle, wb_send_valid, send_req);
      errors++;
    end
    if (|send_req) begin
      pick = rr_pick(send_req, send_last);
      if (pick != lowest(send_req)) send_rotations++;
      if (wb_send_index !== wb_index[pick*WB_W+:WB_W]) begin
        $error("cycle %0d: send index %0d, expected %0d of entry %0d", cycle, wb_send_index,
               wb_index[pick*WB_W+:WB_W], pick);
        errors++;
      end
      expect_ack[pick] = 1'b1;
      send_last = pick;
      sends++;
    end

    if (wb_cancel_valid !== (w_wb_drop || (|cancel_req))) begin
      $error("cycle %0d: wb_cancel_valid %0b with drop %0b and requests %h", cycle,
             wb_cancel_valid, w_wb_drop, cancel_req);
      errors++;
    end
    if (w_wb_drop) begin
      if (wb_cancel_index !== w_wb_index) begin
        $error("cycle %0d: cancel index %0d, expected the write stage's %0d", cycle,
               wb_cancel_index, w_wb_index);
        errors++;
      end
    end else if (|cancel_req) begin
      pick = rr_pick(cancel_req, cancel_last);
      if (pick != lowest(cancel_req)) cancel_rotations++;
      if (wb_cancel_index !== wb_index[pick*WB_W+:WB_W]) begin
        $error("cycle %0d: cancel index %0d, expected %0d of entry %0d", cycle, wb_cancel_index,
               wb_index[pick*WB_W+:WB_W], pick);
        errors++;
      end
      expect_ack[pick] = 1'b1;
      cancel_last = pick;
      cancels++;
    end

    if (wb_req_ack !== expect_ack) begin
      $error("cycle %0d: acknowledge %h, expected %h", cycle, wb_req_ack, expect_ack);
      errors++;
    end
    acked = expect_ack;
  endtask

  // An entry asks for a send or a cancel, never both, and drops the request
  // once it is acknowledged
  task automatic next_requests();
    send_req   = send_req & ~acked;
    cancel_req = cancel_req & ~acked;
    for (int i = 0; i < NUM_ENT; i++) begin
      if (!send_req[i] && !cancel_req[i] && ($urandom_range(23) == 0)) begin
        if ($urandom_range(1)) send_req[i] = 1'b1;
        else cancel_req[i] = 1'b1;
        wb_index[i*WB_W+:WB_W] = WB_W'($urandom);
      end
    end
    w_wb_drop  = $urandom_range(3) == 0;
    w_wb_index = WB_W'($urandom);
  endtask

  initial begin
    send_req   = '0;
    cancel_req = '0;
    wb_index   = '0;
    w_wb_drop  = 1'b0;
    w_wb_index = '0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst = 1'b0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      next_requests();
      #1;
      check_cycle(cycle);
      @(negedge clk);
    end

    if (send_rotations == 0 || cancel_rotations == 0) begin
      $error("coverage hole: %0d send and %0d cancel picks differ from the lowest entry",
             send_rotations, cancel_rotations);
      errors++;
    end
    $display("%0d sends, %0d cancels, %0d and %0d served above a lower waiting entry", sends,
             cancels, send_rotations, cancel_rotations);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d mismatches", errors);
    $finish;
  end

endmodule
