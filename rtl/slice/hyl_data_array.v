`include "hyl_defs.vh"

// Four banks of line data, each row 256 data bits and a SECDED byte per
// 64-bit word. A command holds its bank for two cycles, one per beat, and
// every command reaches its bank two cycles after it is given. Reads come out
// of the macros into one shared register and are checked, corrected and
// written to the data buffer in the next cycle. Writes take the line from the
// buffer one beat per cycle and encode it into a register that drives the
// banks.
module hyl_data_array #(
    parameter SET_W = `HYL_SET_W
) (
    input  wire                   clk,
    input  wire                   rst,
    input  wire                   rd_valid,
    input  wire [            1:0] rd_bank,
    input  wire [      SET_W-3:0] rd_set,
    input  wire [ `HYL_WAY_W-1:0] rd_way,
    input  wire [`HYL_SLOT_W-1:0] rd_slot,
    input  wire                   wr_valid,
    input  wire [            1:0] wr_bank,
    input  wire [      SET_W-3:0] wr_set,
    input  wire [ `HYL_WAY_W-1:0] wr_way,
    input  wire [`HYL_SLOT_W-1:0] wr_slot,
    output wire                   buf_wr_valid,
    output wire                   buf_wr_beat,
    output wire [`HYL_SLOT_W-1:0] buf_wr_slot,
    output wire [`HYL_BEAT_W-1:0] buf_wr_data,
    output wire                   buf_wr_err,
    output wire                   buf_rd_valid,
    output wire                   buf_rd_beat,
    output wire [`HYL_SLOT_W-1:0] buf_rd_slot,
    input  wire [`HYL_BEAT_W-1:0] buf_rd_data,
    output wire                   done_valid,
    output wire [`HYL_SLOT_W-1:0] done_slot,
    output wire                   done_err,
    output wire                   ecc_corrected,
    output wire                   ecc_uncorrectable,
    output wire [            1:0] ecc_bank,
    output wire [           12:0] ecc_row
);

  localparam BANKS = `HYL_NUM_BANKS;
  localparam ROW_W = SET_W - 2 + `HYL_WAY_W + 1;
  localparam ROWS = 1 << ROW_W;
  localparam ECC_ROW_W = 13;
  localparam DATA_W = `HYL_BEAT_W;
  localparam WORD_W = 64;
  localparam WORDS = DATA_W / WORD_W;
  localparam WORD_CHECK_W = 8;
  localparam CHECK_W = WORDS * WORD_CHECK_W;
  localparam RAW_W = DATA_W + CHECK_W;

  // Read pipeline: A registers the bank address, B drives the bank, C sees
  // the macro output, D corrects and writes the buffer
  reg                    rd_a_valid_reg;
  reg                    rd_a_beat_reg;
  reg  [            1:0] rd_a_bank_reg;
  reg  [      ROW_W-2:0] rd_a_line_reg;
  reg  [`HYL_SLOT_W-1:0] rd_a_slot_reg;
  reg                    rd_b_valid_reg;
  reg                    rd_b_beat_reg;
  reg  [            1:0] rd_b_bank_reg;
  reg  [      ROW_W-1:0] rd_b_row_reg;
  reg  [`HYL_SLOT_W-1:0] rd_b_slot_reg;
  reg                    rd_c_valid_reg;
  reg                    rd_c_beat_reg;
  reg  [            1:0] rd_c_bank_reg;
  reg  [      ROW_W-1:0] rd_c_row_reg;
  reg  [`HYL_SLOT_W-1:0] rd_c_slot_reg;
  reg                    rd_d_valid_reg;
  reg                    rd_d_beat_reg;
  reg  [            1:0] rd_d_bank_reg;
  reg  [      ROW_W-1:0] rd_d_row_reg;
  reg  [`HYL_SLOT_W-1:0] rd_d_slot_reg;

  reg  [      RAW_W-1:0] raw_reg;
  reg                    beat0_err_reg;

  // Write pipeline: A encodes the buffer data read in the cycle before, B
  // drives the bank from the encoded word
  reg                    wr_a_valid_reg;
  reg                    wr_a_beat_reg;
  reg  [            1:0] wr_a_bank_reg;
  reg  [      ROW_W-2:0] wr_a_line_reg;
  reg  [`HYL_SLOT_W-1:0] wr_a_slot_reg;
  reg  [      RAW_W-1:0] wr_word_reg;

  // Command intake. A second beat in flight wins over a new command, which
  // the caller must not present then.
  wire                   rd_second = rd_a_valid_reg && !rd_a_beat_reg;
  wire                   rd_start = rd_valid && !rd_second;
  wire                   wr_second = wr_a_valid_reg && !wr_a_beat_reg;
  wire                   wr_start = wr_valid && !wr_second;

  always @(posedge clk) begin
    if (rst) begin
      rd_a_valid_reg <= 1'b0;
      wr_a_valid_reg <= 1'b0;
    end else begin
      rd_a_valid_reg <= rd_second || rd_start;
      wr_a_valid_reg <= wr_second || wr_start;
    end
  end

  always @(posedge clk) begin
    rd_a_beat_reg <= rd_second;
    if (rd_start) begin
      rd_a_bank_reg <= rd_bank;
      rd_a_line_reg <= {rd_set, rd_way};
      rd_a_slot_reg <= rd_slot;
    end

    wr_a_beat_reg <= wr_second;
    if (wr_start) begin
      wr_a_bank_reg <= wr_bank;
      wr_a_line_reg <= {wr_set, wr_way};
      wr_a_slot_reg <= wr_slot;
    end
  end

  // Buffer reads for writes
  assign buf_rd_valid = wr_second || wr_valid;
  assign buf_rd_beat  = wr_second;
  assign buf_rd_slot  = wr_second ? wr_a_slot_reg : wr_slot;

  // Encode the incoming beat
  wire [CHECK_W-1:0] write_check;

  genvar word;
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_encode
      hyl_secded_enc u_enc (
          .data_in  (buf_rd_data[word*WORD_W+:WORD_W]),
          .check_out(write_check[word*WORD_CHECK_W+:WORD_CHECK_W])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (wr_a_valid_reg) begin
      wr_word_reg <= {write_check, buf_rd_data};
    end
  end

  // Banks, each driven from its own address registers
  wire [ROW_W-1:0] rd_a_row = {rd_a_line_reg, rd_a_beat_reg};
  wire [ROW_W-1:0] wr_a_row = {wr_a_line_reg, wr_a_beat_reg};
  wire [BANKS*RAW_W-1:0] bank_rdata;

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      localparam [1:0] BANK_INDEX = bank;

      wire read_here = rd_a_valid_reg && rd_a_bank_reg == BANK_INDEX;
      wire write_here = wr_a_valid_reg && wr_a_bank_reg == BANK_INDEX;

      reg ce_reg;
      reg we_reg;
      reg [ROW_W-1:0] row_reg;

      always @(posedge clk) begin
        if (rst) begin
          ce_reg <= 1'b0;
          we_reg <= 1'b0;
        end else begin
          ce_reg <= read_here || write_here;
          we_reg <= write_here;
        end
      end

      always @(posedge clk) begin
        row_reg <= write_here ? wr_a_row : rd_a_row;
      end

      hyl_sram_sp #(
          .DEPTH       (ROWS),
          .WIDTH       (DATA_W),
          .ADDR_W      (ROW_W),
          .READ_LATENCY(1)
      ) u_data_ram (
          .clk  (clk),
          .ce   (ce_reg),
          .we   (we_reg),
          .addr (row_reg),
          .wdata(wr_word_reg[DATA_W-1:0]),
          .rdata(bank_rdata[bank*RAW_W+:DATA_W])
      );

      hyl_sram_sp #(
          .DEPTH       (ROWS),
          .WIDTH       (CHECK_W),
          .ADDR_W      (ROW_W),
          .READ_LATENCY(1)
      ) u_check_ram (
          .clk  (clk),
          .ce   (ce_reg),
          .we   (we_reg),
          .addr (row_reg),
          .wdata(wr_word_reg[DATA_W+:CHECK_W]),
          .rdata(bank_rdata[bank*RAW_W+DATA_W+:CHECK_W])
      );
    end
  endgenerate

  // Read stages B to D
  always @(posedge clk) begin
    if (rst) begin
      rd_b_valid_reg <= 1'b0;
      rd_c_valid_reg <= 1'b0;
      rd_d_valid_reg <= 1'b0;
    end else begin
      rd_b_valid_reg <= rd_a_valid_reg;
      rd_c_valid_reg <= rd_b_valid_reg;
      rd_d_valid_reg <= rd_c_valid_reg;
    end
  end

  always @(posedge clk) begin
    rd_b_beat_reg <= rd_a_beat_reg;
    rd_b_bank_reg <= rd_a_bank_reg;
    rd_b_row_reg  <= rd_a_row;
    rd_b_slot_reg <= rd_a_slot_reg;
    rd_c_beat_reg <= rd_b_beat_reg;
    rd_c_bank_reg <= rd_b_bank_reg;
    rd_c_row_reg  <= rd_b_row_reg;
    rd_c_slot_reg <= rd_b_slot_reg;
    rd_d_beat_reg <= rd_c_beat_reg;
    rd_d_bank_reg <= rd_c_bank_reg;
    rd_d_row_reg  <= rd_c_row_reg;
    rd_d_slot_reg <= rd_c_slot_reg;
  end

  // Bank output register
  always @(posedge clk) begin
    if (rd_c_valid_reg) begin
      raw_reg <= bank_rdata[rd_c_bank_reg*RAW_W+:RAW_W];
    end
  end

  // Check and correct
  wire [DATA_W-1:0] fixed_data;
  wire [ WORDS-1:0] word_corrected;
  wire [ WORDS-1:0] word_err;

  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_decode
      hyl_secded_dec u_dec (
          .data_in      (raw_reg[word*WORD_W+:WORD_W]),
          .check_in     (raw_reg[DATA_W+word*WORD_CHECK_W+:WORD_CHECK_W]),
          .data_out     (fixed_data[word*WORD_W+:WORD_W]),
          .corrected    (word_corrected[word]),
          .uncorrectable(word_err[word])
      );
    end
  endgenerate

  wire fixed_corrected = |word_corrected;
  wire fixed_err = |word_err;

  always @(posedge clk) begin
    if (rd_d_valid_reg && !rd_d_beat_reg) begin
      beat0_err_reg <= fixed_err;
    end
  end

  // Buffer write and results
  assign buf_wr_valid      = rd_d_valid_reg;
  assign buf_wr_beat       = rd_d_beat_reg;
  assign buf_wr_slot       = rd_d_slot_reg;
  assign buf_wr_data       = fixed_data;
  assign buf_wr_err        = fixed_err;

  assign done_valid        = rd_d_valid_reg && rd_d_beat_reg;
  assign done_slot         = rd_d_slot_reg;
  assign done_err          = fixed_err || beat0_err_reg;

  assign ecc_corrected     = rd_d_valid_reg && fixed_corrected;
  assign ecc_uncorrectable = rd_d_valid_reg && fixed_err;
  assign ecc_bank          = rd_d_bank_reg;

  generate
    if (ROW_W < ECC_ROW_W) begin : g_row_pad
      assign ecc_row = {{(ECC_ROW_W - ROW_W) {1'b0}}, rd_d_row_reg};
    end else begin : g_row_full
      assign ecc_row = rd_d_row_reg[ECC_ROW_W-1:0];
    end
  endgenerate

`ifdef HYL_SIM
  // Test hook: bits 0 to 255 are data, 256 to 287 the check bytes
  task tb_flip(input [1:0] flip_bank, input [12:0] row, input [8:0] bit_index);
    integer row_index;
    integer data_bit;
    integer check_bit;
    begin
      row_index = {19'd0, row};
      data_bit  = {23'd0, bit_index};
      check_bit = data_bit - DATA_W;
      if (data_bit < DATA_W) begin
        case (flip_bank)
          2'd0: g_bank[0].u_data_ram.tb_flip(row_index, data_bit);
          2'd1: g_bank[1].u_data_ram.tb_flip(row_index, data_bit);
          2'd2: g_bank[2].u_data_ram.tb_flip(row_index, data_bit);
          default: g_bank[3].u_data_ram.tb_flip(row_index, data_bit);
        endcase
      end else begin
        case (flip_bank)
          2'd0: g_bank[0].u_check_ram.tb_flip(row_index, check_bit);
          2'd1: g_bank[1].u_check_ram.tb_flip(row_index, check_bit);
          2'd2: g_bank[2].u_check_ram.tb_flip(row_index, check_bit);
          default: g_bank[3].u_check_ram.tb_flip(row_index, check_bit);
        endcase
      end
    end
  endtask
`endif

endmodule
