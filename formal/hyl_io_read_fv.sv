// Formal harness for hyl_io_read: R bursts leave in the order their AR was
// taken, each with its own ID, AxLEN + 1 beats and RLAST on the last, and at
// most 16 bursts wait for RLAST. The master numbers its bursts in ARID[4:0],
// which the bridge does not read.
`include "hyl_defs.vh"

module hyl_io_read_fv (
    input logic clk,
    input logic reset_request,
    input logic link_up,

    input logic                    s_io_arvalid,
    input logic [`HYL_IO_ID_W-1:0] s_io_arid,
    input logic [   `HYL_PA_W-1:0] s_io_araddr,
    input logic [             7:0] s_io_arlen,
    input logic [             2:0] s_io_arsize,
    input logic [             1:0] s_io_arburst,
    input logic                    s_io_rready,

    input logic                   req_take,
    input logic                   data_valid,
    input logic [`HYL_DDAT_W-1:0] data_flit,
    input logic                   m_srsp_credit
);

  localparam SEQ_W = 5;
  localparam HIGH_W = `HYL_IO_ID_W - SEQ_W;
  localparam NUMBERS = 1 << SEQ_W;
  localparam READS_WAITING = 16;
  localparam INFO_DEPTH = 15;
  localparam INFO_ADDR_W = 4;
  localparam INFO_W = `HYL_IO_ID_W + 12 + 8 + 3 + 2;

  // Reset in the first cycle and whenever the environment asks for it
  logic started_reg = 1'b0;
  wire  rst = !started_reg || reset_request;

  always_ff @(posedge clk) begin
    started_reg <= 1'b1;
  end

  wire                      s_io_arready;
  wire                      s_io_rvalid;
  wire [  `HYL_IO_ID_W-1:0] s_io_rid;
  wire [`HYL_IO_DATA_W-1:0] s_io_rdata;
  wire [               1:0] s_io_rresp;
  wire                      s_io_rlast;
  wire                      req_valid;
  wire [   `HYL_LINE_W-1:0] req_line;
  wire [   `HYL_TXID_W-1:0] req_txid;
  wire                      m_srsp_valid;
  wire [   `HYL_SRSP_W-1:0] m_srsp_flit;

  hyl_io_read dut (
      .clk          (clk),
      .rst          (rst),
      .link_up      (link_up),
      .s_io_arvalid (s_io_arvalid),
      .s_io_arready (s_io_arready),
      .s_io_arid    (s_io_arid),
      .s_io_araddr  (s_io_araddr),
      .s_io_arlen   (s_io_arlen),
      .s_io_arsize  (s_io_arsize),
      .s_io_arburst (s_io_arburst),
      .s_io_rvalid  (s_io_rvalid),
      .s_io_rready  (s_io_rready),
      .s_io_rid     (s_io_rid),
      .s_io_rdata   (s_io_rdata),
      .s_io_rresp   (s_io_rresp),
      .s_io_rlast   (s_io_rlast),
      .req_valid    (req_valid),
      .req_line     (req_line),
      .req_txid     (req_txid),
      .req_take     (req_take),
      .data_valid   (data_valid),
      .data_flit    (data_flit),
      .m_srsp_valid (m_srsp_valid),
      .m_srsp_flit  (m_srsp_flit),
      .m_srsp_credit(m_srsp_credit)
  );

  wire ar_take = s_io_arvalid && s_io_arready;
  wire r_take = s_io_rvalid && s_io_rready;

  // Bursts by number: the rest of the ID and the length
  logic [SEQ_W-1:0] next_number_reg;
  logic [SEQ_W-1:0] expected_number_reg;
  logic [7:0] beat_reg;
  logic [HIGH_W-1:0] high_reg[0:NUMBERS-1];
  logic [7:0] length_reg[0:NUMBERS-1];

  wire [SEQ_W-1:0] outstanding = next_number_reg - expected_number_reg;
  wire [7:0] expected_length = length_reg[expected_number_reg];
  wire [`HYL_IO_ID_W-1:0] expected_id = {high_reg[expected_number_reg], expected_number_reg};

  always_ff @(posedge clk) begin
    if (rst) begin
      next_number_reg     <= '0;
      expected_number_reg <= '0;
      beat_reg            <= '0;
    end else begin
      if (ar_take) begin
        next_number_reg <= next_number_reg + 1'b1;
        high_reg[next_number_reg] <= s_io_arid[`HYL_IO_ID_W-1:SEQ_W];
        length_reg[next_number_reg] <= s_io_arlen;
      end
      if (r_take) begin
        if (s_io_rlast) begin
          expected_number_reg <= expected_number_reg + 1'b1;
          beat_reg <= '0;
        end else begin
          beat_reg <= beat_reg + 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (!rst) begin
      assume (!s_io_arvalid || (s_io_arid[SEQ_W-1:0] == next_number_reg));
      assume (!req_take || req_valid);
    end
  end

  always_comb begin
    if (!rst) begin
      a_r_for_a_burst : assert (!s_io_rvalid || (outstanding != '0));
      a_r_id : assert (!s_io_rvalid || (s_io_rid == expected_id));
      a_r_last : assert (!s_io_rvalid || (s_io_rlast == (beat_reg == expected_length)));
      a_bursts_in_flight : assert (outstanding <= READS_WAITING);
      c_second_burst_out :
      cover (r_take && s_io_rlast && (expected_number_reg == 1) && (expected_length != 0));
    end
  end

  // ---------------------------------------------------------------------------
  // Helper invariants: the burst queue, the R walker and the R register hold
  // the numbered bursts in order

  wire [INFO_ADDR_W-1:0] info_rd_ptr = dut.u_info_fifo.rd_ptr_reg;
  wire [INFO_ADDR_W-1:0] info_wr_ptr = dut.u_info_fifo.wr_ptr_reg;
  wire [INFO_ADDR_W:0] info_count = dut.u_info_fifo.count_reg;
  wire last_waiting = dut.r_valid_reg && dut.r_last_reg;
  wire [SEQ_W-1:0] walker_number = expected_number_reg + last_waiting;
  wire [SEQ_W-1:0] head_number = walker_number + dut.walk_valid_reg;
  wire [7:0] walker_sent = last_waiting ? 8'd0 : beat_reg + dut.r_valid_reg;

  // Queue positions wrap at 15, which is not a power of two
  function automatic [INFO_ADDR_W-1:0] info_slot(input [INFO_ADDR_W:0] position);
    info_slot = (position >= INFO_DEPTH) ? INFO_ADDR_W'(position - INFO_DEPTH) :
        position[INFO_ADDR_W-1:0];
  endfunction

  always_comb begin
    if (!rst) begin
      h_info_pointers : assert ((info_rd_ptr < INFO_DEPTH) && (info_wr_ptr < INFO_DEPTH));
      h_info_span :
      assert ((info_count <= INFO_DEPTH) && (info_wr_ptr == info_slot(info_rd_ptr + info_count)));
      h_outstanding : assert (outstanding == info_count + dut.walk_valid_reg + last_waiting);
      h_register_beat : assert (!dut.r_valid_reg || (beat_reg <= expected_length));
      h_register_id : assert (!dut.r_valid_reg || (dut.r_id_reg == expected_id));
      h_register_last :
      assert (!dut.r_valid_reg || (dut.r_last_reg == (beat_reg == expected_length)));
      h_walker_follows : assert (!(dut.r_valid_reg && !dut.r_last_reg) || dut.walk_valid_reg);
      h_mid_burst : assert ((beat_reg == '0) || last_waiting || dut.walk_valid_reg);
      h_idle_beat : assert ((outstanding != '0) || (beat_reg == '0));
      h_walker_id :
      assert (!dut.walk_valid_reg || (dut.walk_id_reg == {high_reg[walker_number], walker_number}));
      h_walker_left :
      assert (!dut.walk_valid_reg || ((dut.walk_left_reg == length_reg[walker_number] - walker_sent) &&
          (walker_sent <= length_reg[walker_number])));
      h_beats_bound :
      assert (last_waiting || !dut.walk_valid_reg || (beat_reg + dut.r_valid_reg <=
          length_reg[walker_number]));
    end
  end

  genvar k;
  generate
    for (k = 0; k < INFO_DEPTH; k = k + 1) begin : g_info
      wire [INFO_ADDR_W-1:0] slot = info_slot(info_rd_ptr + k);
      wire [INFO_W-1:0] entry = dut.u_info_fifo.storage_reg[slot];
      wire [SEQ_W-1:0] number = head_number + k;

      always_comb begin
        if (!rst && (k < info_count)) begin
          h_info_number : assert (entry[INFO_W-`HYL_IO_ID_W+:SEQ_W] == number);
          h_info_high : assert (entry[INFO_W-1-:HIGH_W] == high_reg[number]);
          h_info_length : assert (entry[5+:8] == length_reg[number]);
        end
      end
    end
  endgenerate

  wire unused_ok = &{1'b0, s_io_rdata, s_io_rresp, req_line, req_txid, m_srsp_valid, m_srsp_flit};

endmodule
