// Formal harness for hyl_io_bursts: B per write burst, in order per ID
`include "hyl_defs.vh"

module hyl_io_bursts_fv #(
    parameter BURSTS  = 4,
    parameter BURST_W = 2
) (
    input logic                    clk,
    input logic                    reset_request,
    input logic                    alloc_request,
    input logic [`HYL_IO_ID_W-1:0] alloc_id,
    input logic                    alloc_err,
    input logic                    op_alloc_valid,
    input logic [     BURST_W-1:0] op_alloc_index,
    input logic                    data_done_valid,
    input logic [     BURST_W-1:0] data_done_index,
    input logic                    op_done_valid,
    input logic [     BURST_W-1:0] op_done_index,
    input logic                    op_done_err,
    input logic                    s_io_bready
);

  localparam ID_W = `HYL_IO_ID_W;
  localparam OPS_W = 3;
  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;

  // Reset in the first cycle and whenever the environment asks for it
  logic started_reg = 1'b0;
  wire  rst = !started_reg || reset_request;

  always_ff @(posedge clk) begin
    started_reg <= 1'b1;
  end

  wire               free_valid;
  wire [BURST_W-1:0] free_index;
  wire               s_io_bvalid;
  wire [   ID_W-1:0] s_io_bid;
  wire [        1:0] s_io_bresp;

  // A burst starts only when an entry is free
  wire               alloc_valid = alloc_request && free_valid;

  hyl_io_bursts #(
      .BURSTS (BURSTS),
      .BURST_W(BURST_W)
  ) dut (
      .clk            (clk),
      .rst            (rst),
      .free_valid     (free_valid),
      .free_index     (free_index),
      .alloc_valid    (alloc_valid),
      .alloc_id       (alloc_id),
      .alloc_err      (alloc_err),
      .op_alloc_valid (op_alloc_valid),
      .op_alloc_index (op_alloc_index),
      .data_done_valid(data_done_valid),
      .data_done_index(data_done_index),
      .op_done_valid  (op_done_valid),
      .op_done_index  (op_done_index),
      .op_done_err    (op_done_err),
      .s_io_bvalid    (s_io_bvalid),
      .s_io_bready    (s_io_bready),
      .s_io_bid       (s_io_bid),
      .s_io_bresp     (s_io_bresp)
  );

  wire b_take = s_io_bvalid && s_io_bready;
  wire [BURST_W-1:0] b_entry = dut.b_entry_reg;

  // Shadow of every burst: membership, ID, age, open operations, data and error
  logic [BURSTS-1:0] member_reg;
  logic [ID_W-1:0] id_reg[0:BURSTS-1];
  logic [BURSTS-1:0] older_reg[0:BURSTS-1];
  logic [OPS_W-1:0] open_reg[0:BURSTS-1];
  logic [BURSTS-1:0] data_done_reg;
  logic [BURSTS-1:0] err_reg;
  integer i;
  integer j;

  always_ff @(posedge clk) begin
    if (rst) begin
      member_reg <= '0;
    end else begin
      for (i = 0; i < BURSTS; i = i + 1) begin
        if (op_alloc_valid && (op_alloc_index == i) && !(op_done_valid && (op_done_index == i))) begin
          open_reg[i] <= open_reg[i] + 1'b1;
        end else if (op_done_valid && (op_done_index == i) && !(op_alloc_valid && (op_alloc_index == i))) begin
          open_reg[i] <= open_reg[i] - 1'b1;
        end
        if (data_done_valid && (data_done_index == i)) begin
          data_done_reg[i] <= 1'b1;
        end
        if (op_done_valid && (op_done_index == i) && op_done_err) begin
          err_reg[i] <= 1'b1;
        end
      end
      if (b_take) begin
        member_reg[b_entry] <= 1'b0;
      end
      if (alloc_valid) begin
        member_reg[free_index] <= 1'b1;
        id_reg[free_index] <= alloc_id;
        open_reg[free_index] <= '0;
        data_done_reg[free_index] <= 1'b0;
        err_reg[free_index] <= alloc_err;
        for (i = 0; i < BURSTS; i = i + 1) begin
          older_reg[i][free_index] <= 1'b0;
        end
        older_reg[free_index] <= member_reg & ~(b_take ? ({{(BURSTS - 1) {1'b0}}, 1'b1} << b_entry) : '0);
      end
    end
  end

  // The write side starts operations only while a burst takes data, and
  // finishes only operations it started
  always_comb begin
    if (!rst) begin
      assume (!op_alloc_valid || (member_reg[op_alloc_index] && !data_done_reg[op_alloc_index] &&
          (open_reg[op_alloc_index] != {OPS_W{1'b1}})));
      assume (!data_done_valid || (member_reg[data_done_index] && !data_done_reg[data_done_index]));
      assume (!op_done_valid || (member_reg[op_done_index] && (open_reg[op_done_index] != '0)));
      assume (!(alloc_valid && op_alloc_valid && (op_alloc_index == free_index)));
      assume (!(alloc_valid && data_done_valid && (data_done_index == free_index)));
      assume (!(alloc_valid && op_done_valid && (op_done_index == free_index)));
    end
  end

  // The burst that gets B is the oldest of its ID
  logic b_oldest;

  always_comb begin
    b_oldest = 1'b1;
    for (j = 0; j < BURSTS; j = j + 1) begin
      if (member_reg[j] && older_reg[b_entry][j] && (id_reg[j] == id_reg[b_entry])) begin
        b_oldest = 1'b0;
      end
    end
  end

  always_comb begin
    if (!rst) begin
      a_free_entry : assert (free_valid == !(&member_reg));
      a_free_index : assert (!free_valid || !member_reg[free_index]);
      a_b_for_member : assert (!s_io_bvalid || member_reg[b_entry]);
      a_b_id : assert (!s_io_bvalid || (s_io_bid == id_reg[b_entry]));
      a_b_after_done :
      assert (!s_io_bvalid || (data_done_reg[b_entry] && (open_reg[b_entry] == '0)));
      a_b_in_order : assert (!s_io_bvalid || b_oldest);
      a_b_resp : assert (!b_take || (s_io_bresp == (err_reg[b_entry] ? RESP_SLVERR : RESP_OKAY)));
      c_second_of_id :
      cover (b_take && (older_reg[b_entry] != '0) && (id_reg[0] == id_reg[1]) &&
          member_reg[0] && member_reg[1]);
    end
  end

  // ---------------------------------------------------------------------------
  // Helper invariants: the age matrix is a strict order on the members, and
  // the entry state and the per-ID links of the order block agree with it

  genvar e;
  genvar f;
  generate
    for (e = 0; e < BURSTS; e = e + 1) begin : g_entry
      logic same_older;
      logic same_younger;
      logic pred_youngest;
      integer k;

      wire [BURST_W-1:0] pred = dut.u_order.pred_reg[e];

      always_comb begin
        same_older = 1'b0;
        same_younger = 1'b0;
        pred_youngest = 1'b1;
        for (k = 0; k < BURSTS; k = k + 1) begin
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
          h_id : assert (dut.u_order.id_reg[e] == id_reg[e]);
          h_open : assert (dut.count_reg[e] == {{(BURST_W + 1 - OPS_W) {1'b0}}, open_reg[e]});
          h_data_done : assert (dut.data_done_reg[e] == data_done_reg[e]);
          h_err : assert (dut.err_reg[e] == err_reg[e]);
          h_has_pred : assert (dut.u_order.has_pred_reg[e] == same_older);
          h_tail : assert (dut.u_order.tail_reg[e] == !same_younger);
          h_pred :
          assert (!same_older || (member_reg[pred] && (id_reg[pred] == id_reg[e]) &&
              older_reg[e][pred] && pred_youngest));
        end
      end

      for (f = 0; f < BURSTS; f = f + 1) begin : g_other
        for (genvar g = 0; g < BURSTS; g = g + 1) begin : g_third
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
      h_in_list : assert (dut.u_order.in_list_reg == member_reg);
      h_b_err : assert (!s_io_bvalid || (dut.b_err_reg == err_reg[b_entry]));
    end
  end

endmodule
