`include "hyl_defs.vh"

module tracker_entry_equiv (
    input wire clk
);

  reg first = 1'b1;
  always @(posedge clk) first <= 1'b0;

  // Reset in the first cycle, and again at any cycle
  (* anyseq *) reg reset_request;
  wire rst = first || reset_request;

  wire entry_differs;
  wire slot_differs;

  wire [`HYL_LINE_W-1:0] entry_line_gold, entry_line_gate, slot_line_gold, slot_line_gate;
  wire [`HYL_AGENT_W-1:0] entry_agent_gold, entry_agent_gate, slot_agent_gold, slot_agent_gate;
  wire [2:0] entry_op_gold, entry_op_gate, slot_op_gold, slot_op_gate;
  wire [`HYL_TXID_W-1:0] entry_txid_gold, entry_txid_gate;
  wire [`HYL_COS_W-1:0] entry_cos_gold, entry_cos_gate;
  wire [`HYL_WAY_W-1:0] entry_way_gold, entry_way_gate;
  wire [1:0] entry_grant_gold, entry_grant_gate;
  wire [`HYL_WB_W-1:0] entry_wb_index_gold, entry_wb_index_gate;
  wire entry_generation_gold, entry_generation_gate;

  // Inputs left open here are free in every cycle
  miter_entry entry (
      .in_clk(clk),
      .in_rst(rst),
      .gold_line(entry_line_gold),
      .gate_line(entry_line_gate),
      .gold_agent(entry_agent_gold),
      .gate_agent(entry_agent_gate),
      .gold_op(entry_op_gold),
      .gate_op(entry_op_gate),
      .gold_txid(entry_txid_gold),
      .gate_txid(entry_txid_gate),
      .gold_cos(entry_cos_gold),
      .gate_cos(entry_cos_gate),
      .gold_way(entry_way_gold),
      .gate_way(entry_way_gate),
      .gold_grant(entry_grant_gold),
      .gate_grant(entry_grant_gate),
      .gold_wb_index(entry_wb_index_gold),
      .gate_wb_index(entry_wb_index_gate),
      .gold_generation(entry_generation_gold),
      .gate_generation(entry_generation_gate),
      .trigger(entry_differs)
  );

  miter_slot slot (
      .in_clk(clk),
      .in_rst(rst),
      .gold_line(slot_line_gold),
      .gate_line(slot_line_gate),
      .gold_agent(slot_agent_gold),
      .gate_agent(slot_agent_gate),
      .gold_op(slot_op_gold),
      .gate_op(slot_op_gate),
      .trigger(slot_differs)
  );

  // Both copies power up alike in the fields that have no reset
  always @(*) begin
    if (first) begin
      assume (entry_line_gold == entry_line_gate);
      assume (entry_agent_gold == entry_agent_gate);
      assume (entry_op_gold == entry_op_gate);
      assume (entry_txid_gold == entry_txid_gate);
      assume (entry_cos_gold == entry_cos_gate);
      assume (entry_way_gold == entry_way_gate);
      assume (entry_grant_gold == entry_grant_gate);
      assume (entry_wb_index_gold == entry_wb_index_gate);
      assume (entry_generation_gold == entry_generation_gate);
      assume (slot_line_gold == slot_line_gate);
      assume (slot_agent_gold == slot_agent_gate);
      assume (slot_op_gold == slot_op_gate);
    end
  end

  // Every output agrees from the first reset on
  always @(*) begin
    if (!first) begin
      a_entry_outputs : assert (!entry_differs);
      a_slot_outputs : assert (!slot_differs);
    end
  end

endmodule
