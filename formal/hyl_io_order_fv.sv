// Formal harness for hyl_io_order, against an age matrix of our own
module hyl_io_order_fv #(
    parameter ENTRIES = 4,
    parameter INDEX_W = 2,
    parameter ID_W = 2
) (
    input logic               clk,
    input logic               reset_request,
    input logic               alloc_valid,
    input logic [INDEX_W-1:0] alloc_index,
    input logic [   ID_W-1:0] alloc_id,
    input logic [ENTRIES-1:0] release_mask
);

  // Reset in the first cycle and whenever the environment asks for it
  logic started_reg = 1'b0;
  wire  rst = !started_reg || reset_request;

  always_ff @(posedge clk) begin
    started_reg <= 1'b1;
  end

  wire [     ENTRIES-1:0] in_list;
  wire [     ENTRIES-1:0] head;
  wire [ENTRIES*ID_W-1:0] ids;

  hyl_io_order #(
      .ENTRIES(ENTRIES),
      .INDEX_W(INDEX_W),
      .ID_W   (ID_W)
  ) dut (
      .clk         (clk),
      .rst         (rst),
      .alloc_valid (alloc_valid),
      .alloc_index (alloc_index),
      .alloc_id    (alloc_id),
      .release_mask(release_mask),
      .in_list     (in_list),
      .head        (head),
      .ids         (ids)
  );

  // Shadow: membership, IDs, and which entry joined before which
  logic [ENTRIES-1:0] member_reg;
  logic [ID_W-1:0] id_reg[0:ENTRIES-1];
  logic [ENTRIES-1:0] older_reg[0:ENTRIES-1];
  logic [ENTRIES-1:0] oldest;
  integer i;
  integer j;

  always_ff @(posedge clk) begin
    if (rst) begin
      member_reg <= '0;
    end else begin
      member_reg <= (member_reg & ~release_mask) |
          (alloc_valid ? ({{(ENTRIES - 1) {1'b0}}, 1'b1} << alloc_index) : '0);
      // Row e names the entries that joined before e. A new entry is younger
      // than every member, including a row that still names its slot.
      if (alloc_valid) begin
        id_reg[alloc_index] <= alloc_id;
        for (i = 0; i < ENTRIES; i = i + 1) begin
          older_reg[i][alloc_index] <= 1'b0;
        end
        older_reg[alloc_index] <= member_reg & ~release_mask;
      end
    end
  end

  // An entry is the oldest of its ID when no older member shares the ID
  always_comb begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      oldest[i] = member_reg[i];
      for (j = 0; j < ENTRIES; j = j + 1) begin
        if (member_reg[j] && older_reg[i][j] && (id_reg[j] == id_reg[i])) begin
          oldest[i] = 1'b0;
        end
      end
    end
  end

  // The caller takes a free entry and releases only the head of an ID
  always_comb begin
    if (!rst) begin
      assume (!alloc_valid || !member_reg[alloc_index]);
      assume (alloc_index < ENTRIES);
      assume ((release_mask & ~oldest) == '0);
    end
  end

  genvar e;
  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_entry
      always_comb begin
        if (!rst) begin
          a_member : assert (in_list[e] == member_reg[e]);
          a_id : assert (!member_reg[e] || (ids[e*ID_W+:ID_W] == id_reg[e]));
          a_head_is_oldest : assert (head[e] == oldest[e]);
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Helper invariants: the age matrix is a strict order on the members, and
  // the links of the block agree with it

  genvar f;
  genvar g;
  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_link
      logic same_older;
      logic same_younger;
      logic pred_youngest;
      integer k;

      wire [INDEX_W-1:0] pred = dut.pred_reg[e];

      always_comb begin
        same_older = 1'b0;
        same_younger = 1'b0;
        pred_youngest = 1'b1;
        for (k = 0; k < ENTRIES; k = k + 1) begin
          if (member_reg[k] && (id_reg[k] == id_reg[e])) begin
            if (older_reg[e][k]) begin
              same_older = 1'b1;
            end
            if (older_reg[k][e]) begin
              same_younger = 1'b1;
            end
            if (older_reg[e][k] && older_reg[k][pred]) begin
              pred_youngest = 1'b0;
            end
          end
        end
      end

      always_comb begin
        if (!rst && member_reg[e]) begin
          h_not_own_elder : assert (!older_reg[e][e]);
          h_has_pred : assert (dut.has_pred_reg[e] == same_older);
          h_tail : assert (dut.tail_reg[e] == !same_younger);
          h_pred :
          assert (!same_older || ((pred < ENTRIES) && member_reg[pred] && (id_reg[pred] == id_reg[e]) &&
              older_reg[e][pred] && pred_youngest));
        end
      end

      for (f = 0; f < ENTRIES; f = f + 1) begin : g_other
        for (g = 0; g < ENTRIES; g = g + 1) begin : g_third
          always_comb begin
            if (!rst && member_reg[e] && member_reg[f] && member_reg[g] && older_reg[e][f] &&
                older_reg[f][g]) begin
              h_transitive : assert (older_reg[e][g]);
            end
          end
        end

        if (f != e) begin : g_pair
          always_comb begin
            if (!rst && member_reg[e] && member_reg[f]) begin
              h_total : assert (older_reg[e][f] != older_reg[f][e]);
            end
          end
        end
      end
    end
  endgenerate

  always_comb begin
    if (!rst) begin
      c_three_deep :
      cover ((in_list == {ENTRIES{1'b1}}) && (ids[ID_W-1:0] == ids[2*ID_W-1:ID_W]) &&
          (ids[ID_W-1:0] == ids[3*ID_W-1:2*ID_W]) && head[2] && !head[0] && !head[1]);
    end
  end

endmodule
