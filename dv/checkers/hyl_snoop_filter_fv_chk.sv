// Bound checker for hyl_snoop_filter: the victim is never a way that was
// locked at the lookup, and there is one whenever a way was not
module hyl_snoop_filter_fv_chk #(
    parameter WAYS  = 12,
    parameter WAY_W = 4
) (
    input logic             clk,
    input logic             rst,
    input logic             lookup_valid,
    input logic [ WAYS-1:0] lookup_locked,
    input logic             free_found,
    input logic             victim_found,
    input logic [WAY_W-1:0] victim_way
);

  logic [1:0] looked_up;
  logic [WAYS-1:0] locked[2];

  always_ff @(posedge clk) begin
    if (rst) begin
      looked_up <= '0;
    end else begin
      looked_up <= {looked_up[0], lookup_valid};
    end
    locked[0] <= lookup_locked;
    locked[1] <= locked[0];
  end

  a_victim_unlocked :
  assert property (@(posedge clk) disable iff (rst)
      victim_found |-> victim_way < WAYS && !locked[1][victim_way])
  else
    $error(
        "hyl_snoop_filter: victim way %0d was locked (%b)",
        $sampled(
            victim_way
        ),
        $sampled(
            locked[1]
        )
    );

  a_victim_when_unlocked :
  assert property (@(posedge clk) disable iff (rst)
      victim_found == (looked_up[1] && locked[1] != '1))
  else
    $error(
        "hyl_snoop_filter: victim_found %b with locked ways %b",
        $sampled(
            victim_found
        ),
        $sampled(
            locked[1]
        )
    );

  a_free_is_victim :
  assert property (@(posedge clk) disable iff (rst) free_found |-> victim_found)
  else $error("hyl_snoop_filter: a free way but no victim");

endmodule

bind hyl_snoop_filter hyl_snoop_filter_fv_chk #(
    .WAYS (WAYS),
    .WAY_W(WAY_W)
) u_hyl_snoop_filter_fv_chk (
    .clk          (clk),
    .rst          (rst),
    .lookup_valid (lookup_valid),
    .lookup_locked(lookup_locked),
    .free_found   (free_found),
    .victim_found (victim_found),
    .victim_way   (victim_way)
);
