`include "hyl_defs.vh"

// RAM with one read and one write port on the same clock. Arrays over
// FLOP_MAX_BITS bits are built from the cheapest ASAP7 fakeregfile macro,
// tiled in depth and width, and smaller ones from flops. The write mask is
// tied high. A read of the word being written in the same cycle returns the
// old contents.
module hyl_sram_1r1w #(
    parameter DEPTH = 64,
    parameter WIDTH = 64,
    parameter ADDR_W = 6,
    parameter READ_LATENCY = 1,
    parameter FLOP_MAX_BITS = 4096
) (
    input  wire              clk,
    input  wire              we,
    input  wire [ADDR_W-1:0] waddr,
    input  wire [ WIDTH-1:0] wdata,
    input  wire              re,
    input  wire [ADDR_W-1:0] raddr,
    output wire [ WIDTH-1:0] rdata
);

  `include "hyl_sram_macros.vh"

  localparam USE_MACRO = DEPTH * WIDTH > FLOP_MAX_BITS;
  localparam MACRO = best_macro(1);
  localparam MACRO_DEPTH = macro_depth(MACRO);
  localparam MACRO_WIDTH = macro_width(MACRO);
  localparam MACRO_ADDR_W = log2_ceil(MACRO_DEPTH);
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam ROW_W = ADDR_W > MACRO_ADDR_W ? ADDR_W - MACRO_ADDR_W : 1;
  localparam ROW_DATA_W = COLS * MACRO_WIDTH;
  localparam ROW_SPACE = 1 << ROW_W;
  localparam READ_ROWS = ROWS > 1 ? ROW_SPACE : 1;

  wire [WIDTH-1:0] read_data;

`ifdef HYL_SIM
  // Test hook. The tile that holds the bit does the flip, and the task waits
  // for it so that several flips in one time step all land. Macro tiles flip
  // through the SRAM models, which every simulation build compiles in.
  // verilator lint_off UNUSEDSIGNAL
  // verilator lint_off UNDRIVEN
  event   flip_event;
  event   flip_done;
  integer flip_addr;
  integer flip_bit;
  // verilator lint_on UNDRIVEN
  // verilator lint_on UNUSEDSIGNAL

  task tb_flip(input integer addr_index, input integer bit_index);
    begin
      if (addr_index < 0 || addr_index >= DEPTH || bit_index < 0 || bit_index >= WIDTH) begin
        $error("hyl_sram_1r1w: tb_flip(%0d, %0d) outside the array", addr_index, bit_index);
      end else begin
        flip_addr = addr_index;
        flip_bit  = bit_index;
        ->flip_event;
        @(flip_done);
      end
    end
  endtask
`endif

  generate
    if (USE_MACRO) begin : g_macro
      wire [        MACRO_ADDR_W-1:0] macro_waddr;
      wire [        MACRO_ADDR_W-1:0] macro_raddr;
      wire [               ROW_W-1:0] write_row;
      wire [               ROW_W-1:0] read_row;
      wire [          ROW_DATA_W-1:0] write_row_data;
      // The last macro column is wider than the word needs, so its top bits are
      // never read.
      // verilator lint_off UNUSEDSIGNAL
      wire [READ_ROWS*ROW_DATA_W-1:0] row_rdata;
      // verilator lint_on UNUSEDSIGNAL
      wire [          ROW_DATA_W-1:0] write_mask = {ROW_DATA_W{1'b1}};

      if (ADDR_W > MACRO_ADDR_W) begin : g_deep
        assign macro_waddr = waddr[MACRO_ADDR_W-1:0];
        assign macro_raddr = raddr[MACRO_ADDR_W-1:0];
        assign write_row   = waddr[ADDR_W-1:MACRO_ADDR_W];
        assign read_row    = raddr[ADDR_W-1:MACRO_ADDR_W];
      end else begin : g_shallow
        assign macro_waddr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, waddr};
        assign macro_raddr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, raddr};
        assign write_row   = 1'b0;
        assign read_row    = 1'b0;
      end

      if (ROW_DATA_W > WIDTH) begin : g_pad
        assign write_row_data = {{(ROW_DATA_W - WIDTH) {1'b0}}, wdata};
      end else begin : g_no_pad
        assign write_row_data = wdata;
      end

      // Row numbers past the last row read zeros
      if (READ_ROWS > ROWS) begin : g_row_space
        assign row_rdata[READ_ROWS*ROW_DATA_W-1:ROWS*ROW_DATA_W] = {((READ_ROWS - ROWS) * ROW_DATA_W) {1'b0}};
      end

      // Output row select follows the last read. One row needs no select flop.
      if (ROWS > 1) begin : g_row_select
        reg [ROW_W-1:0] read_row_reg;

        always @(posedge clk) begin
          if (re) begin
            read_row_reg <= read_row;
          end
        end

        assign read_data = row_rdata[read_row_reg*ROW_DATA_W+:WIDTH];
      end else begin : g_one_row
        assign read_data = row_rdata[WIDTH-1:0];
      end

      genvar r;
      genvar c;
      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        wire row_we = we && (write_row == r);
        wire row_re = re && (read_row == r);

        for (c = 0; c < COLS; c = c + 1) begin : g_col
          wire [MACRO_WIDTH-1:0] tile_wdata = write_row_data[c*MACRO_WIDTH+:MACRO_WIDTH];
          wire [MACRO_WIDTH-1:0] tile_wmask = write_mask[c*MACRO_WIDTH+:MACRO_WIDTH];
          wire [MACRO_WIDTH-1:0] tile_rdata;

          assign row_rdata[r*ROW_DATA_W+c*MACRO_WIDTH+:MACRO_WIDTH] = tile_rdata;

          case (MACRO)
            15: begin : g_tile
              fakeregfile_128x64 u_macro (
                  .rclk     (clk),
                  .ren_in   (row_re),
                  .raddr_in (macro_raddr),
                  .rdata_out(tile_rdata),
                  .wclk     (clk),
                  .wen_in   (row_we),
                  .waddr_in (macro_waddr),
                  .wdata_in (tile_wdata),
                  .wmask_in (tile_wmask)
              );
            end
            16: begin : g_tile
              fakeregfile_32x46 u_macro (
                  .rclk     (clk),
                  .ren_in   (row_re),
                  .raddr_in (macro_raddr),
                  .rdata_out(tile_rdata),
                  .wclk     (clk),
                  .wen_in   (row_we),
                  .waddr_in (macro_waddr),
                  .wdata_in (tile_wdata),
                  .wmask_in (tile_wmask)
              );
            end
            default:
            begin : g_tile
              fakeregfile_64x64 u_macro (
                  .rclk     (clk),
                  .ren_in   (row_re),
                  .raddr_in (macro_raddr),
                  .rdata_out(tile_rdata),
                  .wclk     (clk),
                  .wen_in   (row_we),
                  .waddr_in (macro_waddr),
                  .wdata_in (tile_wdata),
                  .wmask_in (tile_wmask)
              );
            end
          endcase

`ifdef HYL_SIM
          always @(flip_event) begin
            if ((flip_addr >> MACRO_ADDR_W) == r && flip_bit / MACRO_WIDTH == c) begin
              g_tile.u_macro.tb_flip(flip_addr % MACRO_DEPTH, flip_bit % MACRO_WIDTH);
              ->flip_done;
            end
          end
`endif
        end
      end
    end else begin : g_flops
      // The test hook below is a second writer of the array in simulation.
      // verilator lint_off MULTIDRIVEN
      reg [WIDTH-1:0] array_reg[0:DEPTH-1];
      // verilator lint_on MULTIDRIVEN
      reg [WIDTH-1:0] read_reg;

      always @(posedge clk) begin
        if (we) begin
          array_reg[waddr] <= wdata;
        end
        if (re) begin
          read_reg <= array_reg[raddr];
        end
      end

      assign read_data = read_reg;

`ifdef HYL_SIM
      always @(flip_event) begin
        array_reg[flip_addr][flip_bit] <= ~array_reg[flip_addr][flip_bit];
        ->flip_done;
      end
`endif
    end
  endgenerate

  // Optional output register
  generate
    if (READ_LATENCY > 1) begin : g_out_reg
      reg read_valid_reg;
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        read_valid_reg <= re;
        if (read_valid_reg) begin
          rdata_reg <= read_data;
        end
      end

      assign rdata = rdata_reg;
    end else begin : g_direct
      assign rdata = read_data;
    end
  endgenerate

endmodule
