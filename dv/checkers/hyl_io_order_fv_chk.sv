// Bound checker for hyl_io_order: the head of an ID is its oldest entry
module hyl_io_order_fv_chk #(
    parameter ENTRIES = 16,
    parameter INDEX_W = 4,
    parameter ID_W = 8
) (
    input logic                    clk,
    input logic                    rst,
    input logic                    alloc_valid,
    input logic [     INDEX_W-1:0] alloc_index,
    input logic [        ID_W-1:0] alloc_id,
    input logic [     ENTRIES-1:0] release_mask,
    input logic [     ENTRIES-1:0] in_list,
    input logic [     ENTRIES-1:0] head,
    input logic [ENTRIES*ID_W-1:0] ids
);

  // Members, their IDs and join order
  logic [ENTRIES-1:0] member;
  logic [ID_W-1:0] member_id[ENTRIES];
  longint unsigned joined[ENTRIES];
  longint unsigned joins;
  logic [ENTRIES-1:0] oldest;

  always_ff @(posedge clk) begin
    if (rst) begin
      member <= '0;
      joins  <= 0;
    end else begin
      member <= member & ~release_mask;
      if (alloc_valid) begin
        member[alloc_index] <= 1'b1;
        member_id[alloc_index] <= alloc_id;
        joined[alloc_index] <= joins;
        joins <= joins + 1;
      end
    end
  end

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      oldest[i] = member[i];
      for (int j = 0; j < ENTRIES; j++) begin
        if (member[j] && member_id[j] == member_id[i] && joined[j] < joined[i]) oldest[i] = 1'b0;
      end
    end
  end

  a_member :
  assert property (@(posedge clk) disable iff (rst) in_list == member)
  else
    $error(
        "hyl_io_order: entries %b in the lists, expected %b (%m)",
        $sampled(
            in_list
        ),
        $sampled(
            member
        )
    );

  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
    a_id :
    assert property (@(posedge clk) disable iff (rst) member[e] |-> ids[e*ID_W+:ID_W] == member_id[e])
    else
      $error(
          "hyl_io_order: entry %0d has ID %h, joined with %h",
          e,
          $sampled(
              ids[e*ID_W+:ID_W]
          ),
          $sampled(
              member_id[e]
          )
      );
  end

  a_head_is_oldest :
  assert property (@(posedge clk) disable iff (rst) head == oldest)
  else $error("hyl_io_order: heads %b, oldest per ID %b (%m)", $sampled(head), $sampled(oldest));

  a_release_head :
  assert property (@(posedge clk) disable iff (rst) (release_mask & ~head) == '0)
  else
    $error(
        "hyl_io_order: release %b of entries that are not heads %b (%m)",
        $sampled(
            release_mask
        ),
        $sampled(
            head
        )
    );

endmodule

bind hyl_io_order hyl_io_order_fv_chk #(
    .ENTRIES(ENTRIES),
    .INDEX_W(INDEX_W),
    .ID_W   (ID_W)
) u_hyl_io_order_fv_chk (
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
