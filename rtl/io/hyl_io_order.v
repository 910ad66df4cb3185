`include "hyl_defs.vh"

// Per-ID order over a small pool of entries. Each entry that joins a list
// remembers the youngest entry of its ID already in the lists, which makes it
// the new tail, and an entry is at the head while it has no predecessor. An
// entry leaves when the caller releases it, and its successor becomes head.
module hyl_io_order #(
    parameter ENTRIES = 16,
    parameter INDEX_W = 4,
    parameter ID_W = 8
) (
    input wire clk,
    input wire rst,

    // Join
    input wire               alloc_valid,
    input wire [INDEX_W-1:0] alloc_index,
    input wire [   ID_W-1:0] alloc_id,

    // Leave, any number per cycle
    input wire [ENTRIES-1:0] release_mask,

    output wire [     ENTRIES-1:0] in_list,
    output wire [     ENTRIES-1:0] head,
    output wire [ENTRIES*ID_W-1:0] ids
);

  reg [ENTRIES-1:0] in_list_reg;
  reg [ENTRIES-1:0] in_list_next;
  reg [ENTRIES-1:0] tail_reg;
  reg [ENTRIES-1:0] tail_next;
  reg [ENTRIES-1:0] has_pred_reg;
  reg [ENTRIES-1:0] has_pred_next;
  reg [INDEX_W-1:0] pred_reg[0:ENTRIES-1];
  reg [INDEX_W-1:0] alloc_pred;
  reg alloc_linked;
  reg [ID_W-1:0] id_reg[0:ENTRIES-1];

  integer i;

  assign in_list = in_list_reg;
  assign head = in_list_reg & ~has_pred_reg;

  genvar g;
  generate
    for (g = 0; g < ENTRIES; g = g + 1) begin : g_ids
      assign ids[g*ID_W+:ID_W] = id_reg[g];
    end
  endgenerate

  // Youngest entry of the same ID, unless it leaves now
  always @(*) begin
    alloc_linked = 1'b0;
    alloc_pred   = {INDEX_W{1'b0}};
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (in_list_reg[i] && tail_reg[i] && !release_mask[i] && (id_reg[i] == alloc_id)) begin
        alloc_linked = 1'b1;
        alloc_pred   = i[INDEX_W-1:0];
      end
    end
  end

  always @(*) begin
    in_list_next  = in_list_reg & ~release_mask;
    tail_next     = tail_reg & ~release_mask;
    has_pred_next = has_pred_reg;
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (has_pred_reg[i] && release_mask[pred_reg[i]]) begin
        has_pred_next[i] = 1'b0;
      end
    end
    if (alloc_valid) begin
      in_list_next[alloc_index]  = 1'b1;
      tail_next[alloc_index]     = 1'b1;
      has_pred_next[alloc_index] = alloc_linked;
      if (alloc_linked) begin
        tail_next[alloc_pred] = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      in_list_reg  <= {ENTRIES{1'b0}};
      tail_reg     <= {ENTRIES{1'b0}};
      has_pred_reg <= {ENTRIES{1'b0}};
    end else begin
      in_list_reg  <= in_list_next;
      tail_reg     <= tail_next;
      has_pred_reg <= has_pred_next;
    end
  end

  always @(posedge clk) begin
    if (alloc_valid) begin
      pred_reg[alloc_index] <= alloc_pred;
      id_reg[alloc_index]   <= alloc_id;
    end
  end

endmodule
