// Slice harness shared by the tracker benches, included in the module body
// after the bench's SET_W, INCLUSIVE and COS_MASKS_START

  localparam int SLICE_ID = 0;

  localparam logic [1:0] GRANT_F = `HYL_GRANT_F;
  localparam logic [1:0] GRANT_E = `HYL_GRANT_E;
  localparam logic [1:0] GRANT_M = `HYL_GRANT_M;
  localparam logic [1:0] GRANT_NONE = `HYL_GRANT_NONE;
  localparam logic [2:0] OP_READ_SHARED = `HYL_REQ_READ_SHARED;
  localparam logic [2:0] OP_READ_UNIQUE = `HYL_REQ_READ_UNIQUE;
  localparam logic [2:0] OP_UPGRADE = `HYL_REQ_UPGRADE;
  localparam logic [2:0] OP_IO_WRITE_PART = `HYL_REQ_IO_WRITE_PART;
  localparam logic [2:0] OP_IO_WRITE_FULL = `HYL_REQ_IO_WRITE_FULL;
  localparam logic [1:0] URSP_WRITE_BACK = `HYL_URSP_WRITE_BACK;
  localparam logic [1:0] URSP_EVICT_CLEAN = `HYL_URSP_EVICT_CLEAN;
  localparam logic [1:0] URSP_IO_COMMIT = `HYL_URSP_IO_COMMIT;
  localparam logic [1:0] UDAT_WRITE_BACK = `HYL_UDAT_WRITE_BACK;
  localparam logic [1:0] UDAT_SNOOP = `HYL_UDAT_SNOOP;
  localparam logic [1:0] UDAT_IO_WRITE = `HYL_UDAT_IO_WRITE;
  localparam logic SRSP_RESP = `HYL_SRSP_SNP_RESP;
  localparam logic SRSP_ACK = `HYL_SRSP_COMP_ACK;
  localparam logic [1:0] FINAL_I = `HYL_FINAL_I;
  localparam logic [1:0] FINAL_S = `HYL_FINAL_S;
  localparam logic [1:0] FINAL_KEEP = `HYL_FINAL_KEEP;
  localparam logic [1:0] SNP_SHARED = `HYL_SNP_SHARED;
  localparam logic [1:0] SNP_UNIQUE = `HYL_SNP_UNIQUE;
  localparam logic [1:0] SNP_INV = `HYL_SNP_INV;
  localparam logic [1:0] DRSP_COMP = `HYL_DRSP_COMP;
  localparam logic [1:0] DRSP_WB_ACK = `HYL_DRSP_WB_ACK;
  localparam logic [1:0] DRSP_IO_READY = `HYL_DRSP_IO_READY;
  localparam logic [1:0] DRSP_IO_DONE = `HYL_DRSP_IO_DONE;
  localparam logic [2:0] MY_SLICE = SLICE_ID;
  localparam logic [3:0] IO_AGENT = `HYL_IO_AGENT;

  bit   clk = 0;
  logic rst = 1;
  int   cycle = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Slice ports
  logic init_done;
  logic s_req_valid;
  logic s_req_ready;
  logic [`HYL_AGENT_W+`HYL_REQ_W-1:0] s_req_flit;
  logic s_ursp_valid;
  logic s_ursp_ready;
  logic [`HYL_AGENT_W+`HYL_URSP_W-1:0] s_ursp_flit;
  logic s_srsp_valid;
  logic s_srsp_ready;
  logic [`HYL_AGENT_W+`HYL_SRSP_W-1:0] s_srsp_flit;
  logic s_udat_valid;
  logic s_udat_ready;
  logic [`HYL_AGENT_W+`HYL_UDAT_W-1:0] s_udat_flit;
  logic m_snp_valid;
  logic m_snp_ready;
  logic [`HYL_CORE_W+`HYL_SNP_W-1:0] m_snp_flit;
  logic m_drsp_valid;
  logic m_drsp_ready;
  logic [`HYL_AGENT_W+`HYL_DRSP_W-1:0] m_drsp_flit;
  logic [`HYL_NUM_AGENTS-1:0] m_ddat_req;
  logic m_ddat_go;
  logic [`HYL_AGENT_W-1:0] m_ddat_go_agent;
  logic m_ddat_valid;
  logic [`HYL_DDAT_W-1:0] m_ddat_flit;
  logic m_mem_rd_valid;
  logic m_mem_rd_ready;
  logic [`HYL_ENTRY_W-1:0] m_mem_rd_id;
  logic [`HYL_LINE_W-1:0] m_mem_rd_line;
  logic s_mem_rdata_valid;
  logic s_mem_rdata_ready;
  logic [`HYL_ENTRY_W-1:0] s_mem_rdata_id;
  logic [`HYL_MEM_DATA_W-1:0] s_mem_rdata;
  logic s_mem_rdata_err;
  logic m_mem_wr_valid;
  logic m_mem_wr_ready;
  logic [4:0] m_mem_wr_id;
  logic [`HYL_LINE_W-1:0] m_mem_wr_line;
  logic [`HYL_MEM_DATA_W-1:0] m_mem_wr_data;
  logic s_mem_wresp_valid;
  logic [4:0] s_mem_wresp_id;
  logic s_mem_wresp_err;
  logic [`HYL_EVT_W-1:0] evt;
  logic ecc_err_valid;
  logic [1:0] ecc_err_bank;
  logic [12:0] ecc_err_row;
  logic mem_wr_err;

  // Configuration and maintenance operands, stable while an operation runs
  logic maint_start = 1'b0;
  logic maint_flush = 1'b0;
  logic maint_range = 1'b0;
  logic [SET_W-1:0] maint_first_set = '0;
  logic [SET_W-1:0] maint_last_set = '0;
  logic [`HYL_WAYS-1:0] maint_llc_ways = '0;
  logic [`HYL_LINE_W-1:0] maint_first_line = '0;
  logic [`HYL_LINE_W-1:0] maint_last_line = '0;
  logic [`HYL_FILTER_WAYS-1:0] maint_filter_ways = '0;
  logic maint_done;

  logic [`HYL_COS_MASKS_W-1:0] cos_masks = COS_MASKS_START;
  logic [`HYL_WAYS-1:0] io_mask = 16'h0003;
  logic mask_update = 1'b0;

  hyl_slice #(
      .SLICE_ID (SLICE_ID),
      .INCLUSIVE(INCLUSIVE),
      .SET_W    (SET_W)
  ) dut (
      .clk              (clk),
      .rst              (rst),
      .init_done        (init_done),
      .s_req_valid      (s_req_valid),
      .s_req_ready      (s_req_ready),
      .s_req_flit       (s_req_flit),
      .s_ursp_valid     (s_ursp_valid),
      .s_ursp_ready     (s_ursp_ready),
      .s_ursp_flit      (s_ursp_flit),
      .s_srsp_valid     (s_srsp_valid),
      .s_srsp_ready     (s_srsp_ready),
      .s_srsp_flit      (s_srsp_flit),
      .s_udat_valid     (s_udat_valid),
      .s_udat_ready     (s_udat_ready),
      .s_udat_flit      (s_udat_flit),
      .m_snp_valid      (m_snp_valid),
      .m_snp_ready      (m_snp_ready),
      .m_snp_flit       (m_snp_flit),
      .m_drsp_valid     (m_drsp_valid),
      .m_drsp_ready     (m_drsp_ready),
      .m_drsp_flit      (m_drsp_flit),
      .m_ddat_req       (m_ddat_req),
      .m_ddat_go        (m_ddat_go),
      .m_ddat_go_agent  (m_ddat_go_agent),
      .m_ddat_valid     (m_ddat_valid),
      .m_ddat_flit      (m_ddat_flit),
      .m_mem_rd_valid   (m_mem_rd_valid),
      .m_mem_rd_ready   (m_mem_rd_ready),
      .m_mem_rd_id      (m_mem_rd_id),
      .m_mem_rd_line    (m_mem_rd_line),
      .s_mem_rdata_valid(s_mem_rdata_valid),
      .s_mem_rdata_ready(s_mem_rdata_ready),
      .s_mem_rdata_id   (s_mem_rdata_id),
      .s_mem_rdata      (s_mem_rdata),
      .s_mem_rdata_err  (s_mem_rdata_err),
      .m_mem_wr_valid   (m_mem_wr_valid),
      .m_mem_wr_ready   (m_mem_wr_ready),
      .m_mem_wr_id      (m_mem_wr_id),
      .m_mem_wr_line    (m_mem_wr_line),
      .m_mem_wr_data    (m_mem_wr_data),
      .s_mem_wresp_valid(s_mem_wresp_valid),
      .s_mem_wresp_id   (s_mem_wresp_id),
      .s_mem_wresp_err  (s_mem_wresp_err),
      .cfg_cos_masks    (cos_masks),
      .cfg_io_mask      (io_mask),
      .cfg_repl_mode    (2'd2),
      .cfg_mask_update  (mask_update),
      .maint_start      (maint_start),
      .maint_flush      (maint_flush),
      .maint_range      (maint_range),
      .maint_first_set  (maint_first_set),
      .maint_last_set   (maint_last_set),
      .maint_llc_ways   (maint_llc_ways),
      .maint_filter_ways(maint_filter_ways),
      .maint_first_line (maint_first_line),
      .maint_last_line  (maint_last_line),
      .maint_done       (maint_done),
      .evt              (evt),
      .ecc_err_valid    (ecc_err_valid),
      .ecc_err_bank     (ecc_err_bank),
      .ecc_err_row      (ecc_err_row),
      .mem_wr_err       (mem_wr_err)
  );

  // Read-data match. A go answers a request of two cycles before, and never
  // two cycles running. A request seen in the cycle of a go to the same
  // destination is dropped, because that go may have emptied it.
  int go_pointer = 0;
  logic [`HYL_NUM_AGENTS-1:0] ddat_req_reg;

  task automatic match_requests();
    forever
      @(posedge clk) begin
        if (rst) begin
          ddat_req_reg <= '0;
        end else begin
          ddat_req_reg <= m_ddat_req &
              ~(m_ddat_go ? (`HYL_NUM_AGENTS'(1) << m_ddat_go_agent) : '0);
        end
      end
  endtask

  task automatic match_go();
    forever
      @(posedge clk) begin
        m_ddat_go <= 1'b0;
        if (!rst && !m_ddat_go) begin
          for (int k = 0; k < `HYL_NUM_AGENTS; k++) begin
            automatic int agent = (go_pointer + k) % `HYL_NUM_AGENTS;
            if (ddat_req_reg[agent] && ($urandom_range(0, 1) != 0)) begin
              m_ddat_go <= 1'b1;
              m_ddat_go_agent <= 4'(agent);
              go_pointer = agent + 1;
              break;
            end
          end
        end
      end
  endtask

  // Memory contents, made up from the address until first written
  logic [`HYL_MEM_DATA_W-1:0] mem[logic [`HYL_LINE_W-1:0]];

  function automatic logic [`HYL_MEM_DATA_W-1:0] mem_get(logic [`HYL_LINE_W-1:0] line);
    if (!mem.exists(line)) mem[line] = {16{line[31:0] ^ 32'h5a5a0000}};
    return mem[line];
  endfunction

  // L2 line state and data of the eight cores, and the newest data of each line
  typedef enum {
    I,
    S,
    E,
    M,
    F
  } state_t;

  state_t state[8][logic [`HYL_LINE_W-1:0]];
  logic [`HYL_MEM_DATA_W-1:0] data[8][logic [`HYL_LINE_W-1:0]];
  logic [`HYL_MEM_DATA_W-1:0] golden[logic [`HYL_LINE_W-1:0]];

  function automatic state_t state_of(int core, logic [`HYL_LINE_W-1:0] line);
    return state[core].exists(line) ? state[core][line] : I;
  endfunction

  function automatic void store(int core, logic [`HYL_LINE_W-1:0] line);
    data[core][line] = {$urandom, $urandom, data[core][line][447:0]};
    state[core][line] = M;
    golden[line] = data[core][line];
  endfunction
