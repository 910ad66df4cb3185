`include "hyl_defs.vh"

// Snoop filter of the non-inclusive build, with twelve entries per set (tag,
// core-valid vector, exclusive bit, forwarder) in one macro column per way and
// a separate NRU row. Both arrays are banked by set[1:0] and run in the tag
// pipeline's cycles, so a lookup reads its bank row in the first SRAM cycle
// and its hit entry and victim are registered for decide. In the write stage
// we write one way and the NRU row that the same pass read, or read a
// victim's entry again for its back-invalidation.
module hyl_snoop_filter #(
    parameter SET_W = `HYL_SET_W,
    parameter WAYS  = `HYL_FILTER_WAYS,
    parameter WAY_W = 4
) (
    input  wire clk,
    input  wire rst,
    output wire init_done,

    // Lookup in the first SRAM cycle
    input wire                         lookup_valid,
    input wire [            SET_W-1:0] lookup_set,
    input wire [`HYL_LINE_W-SET_W-4:0] lookup_tag,
    input wire [             WAYS-1:0] lookup_locked,

    // Lookup result in decide
    output wire                      hit,
    output wire [         WAY_W-1:0] hit_way,
    output wire                      hit_locked,
    output wire [`HYL_NUM_CORES-1:0] hit_vector,
    output wire                      hit_excl,
    output wire [   `HYL_CORE_W-1:0] hit_fwd,
    output wire                      free_found,
    output wire                      victim_found,
    output wire [         WAY_W-1:0] victim_way,

    // Bank row and victim choice in the second SRAM cycle, unregistered
    output wire [WAYS*(`HYL_LINE_W-SET_W-3)-1:0] row_tag,
    output wire [                      WAYS-1:0] row_valid,
    output wire [                      WAYS-1:0] row_excl,
    output wire [                     WAY_W-1:0] row_victim_way,

    // Write stage
    input wire                         write_entry,
    input wire                         write_touch,
    input wire                         write_reread,
    input wire [            SET_W-1:0] write_set,
    input wire [            WAY_W-1:0] write_way,
    input wire [`HYL_LINE_W-SET_W-4:0] write_tag,
    input wire [   `HYL_NUM_CORES-1:0] write_vector,
    input wire                         write_excl,
    input wire [      `HYL_CORE_W-1:0] write_fwd,

    // Victim entry, two cycles after its read
    output wire [`HYL_LINE_W-SET_W-4:0] reread_tag,
    output wire [   `HYL_NUM_CORES-1:0] reread_vector,
    output wire                         reread_excl,

    // The same entry one cycle after its read, unregistered
    output wire [`HYL_LINE_W-SET_W-4:0] reread_early_tag,
    output wire [   `HYL_NUM_CORES-1:0] reread_early_vector
);

  localparam TAG_W = `HYL_TAG_BITS(SET_W);
  localparam CORES = `HYL_NUM_CORES;
  localparam CORE_W = `HYL_CORE_W;
  localparam BANKS = `HYL_NUM_BANKS;
  localparam ROW_W = SET_W - 2;
  localparam ROWS = 1 << ROW_W;

  // Entry fields
  localparam F_VECTOR = TAG_W;
  localparam F_EXCL = TAG_W + CORES;
  localparam F_FWD = TAG_W + CORES + 1;
  localparam ENTRY_W = TAG_W + CORES + 1 + CORE_W;
  localparam BANK_ROW_W = WAYS * ENTRY_W;

  // The RAM wrapper builds arrays of up to 4,096 bits from flops, and one
  // bank of NRU rows is 3,072 bits. We store the row with zero padding that
  // takes the bank over that size, so it becomes a macro instead of 3,072
  // flops. Small test builds, where the padding would more than double the
  // row, keep the flops.
  localparam RAM_FLOP_BITS = 4096;
  localparam NRU_PAD_W = RAM_FLOP_BITS / ROWS + 1;
  localparam NRU_STORE_W = ((ROWS * WAYS <= RAM_FLOP_BITS) && (NRU_PAD_W <= 2 * WAYS)) ?
      NRU_PAD_W : WAYS;

  function [WAY_W-1:0] first_way;
    input [WAYS-1:0] ways;
    integer index;
    begin
      first_way = {WAY_W{1'b0}};
      for (index = WAYS - 1; index >= 0; index = index - 1) begin
        if (ways[index]) begin
          first_way = index[WAY_W-1:0];
        end
      end
    end
  endfunction

  // Clear walk after reset
  reg  [ROW_W:0] init_count_reg;
  wire           initializing = !init_count_reg[ROW_W];

  assign init_done = !initializing;

  always @(posedge clk) begin
    if (rst) begin
      init_count_reg <= {(ROW_W + 1) {1'b0}};
    end else if (initializing) begin
      init_count_reg <= init_count_reg + 1'b1;
    end
  end

  // Stage registers
  reg                          s2_valid_reg;
  reg  [                  1:0] s2_bank_reg;
  reg  [            TAG_W-1:0] s2_tag_reg;
  reg  [             WAYS-1:0] s2_locked_reg;

  reg                          hit_reg;
  reg  [            WAY_W-1:0] hit_way_reg;
  reg                          hit_locked_reg;
  reg  [            CORES-1:0] hit_vector_reg;
  reg                          hit_excl_reg;
  reg  [           CORE_W-1:0] hit_fwd_reg;
  reg                          free_found_reg;
  reg                          victim_found_reg;
  reg  [            WAY_W-1:0] victim_way_reg;
  reg  [             WAYS-1:0] d_nru_reg;
  reg  [             WAYS-1:0] w_nru_reg;

  reg                          reread_pending_reg;
  reg  [                  1:0] reread_bank_reg;
  reg  [            WAY_W-1:0] reread_way_reg;
  reg  [            TAG_W-1:0] reread_tag_reg;
  reg  [            CORES-1:0] reread_vector_reg;
  reg                          reread_excl_reg;

  // SRAM outputs of all banks
  wire [ BANKS*BANK_ROW_W-1:0] column_rdata;
  wire [BANKS*NRU_STORE_W-1:0] nru_rdata;

  // Write-stage words
  wire [             WAYS-1:0] write_way_bit = {{(WAYS - 1) {1'b0}}, 1'b1} << write_way;
  wire [          ENTRY_W-1:0] write_word = {write_fwd, write_excl, write_vector, write_tag};
  wire [             WAYS-1:0] nru_touched = w_nru_reg | write_way_bit;
  wire [             WAYS-1:0] nru_update = (&nru_touched) ? write_way_bit : nru_touched;
  wire [      NRU_STORE_W-1:0] nru_word;

  generate
    if (NRU_STORE_W > WAYS) begin : g_nru_pad
      assign nru_word = {{(NRU_STORE_W - WAYS) {1'b0}}, nru_update};
    end else begin : g_nru_exact
      assign nru_word = nru_update;
    end
  endgenerate

  // SRAM ports. The lookup reads in the first SRAM cycle, the write stage
  // writes one column and the NRU row or reads one column, and the clear walk
  // writes every row. The pipeline keeps a bank to one of these per cycle.
  genvar b;
  genvar w;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      wire lookup_here = lookup_valid && (lookup_set[1:0] == b);
      wire write_here = write_set[1:0] == b;
      wire entry_here = write_entry && write_here;
      wire reread_here = write_reread && write_here;
      wire touch_here = write_touch && write_here;

      wire [ROW_W-1:0] row_addr = initializing ? init_count_reg[ROW_W-1:0] :
          lookup_here ? lookup_set[SET_W-1:2] : write_set[SET_W-1:2];
      wire [WAYS-1:0] column_ce = (initializing || lookup_here) ? {WAYS{1'b1}} :
          (entry_here || reread_here) ? write_way_bit : {WAYS{1'b0}};
      wire column_we = initializing || (!lookup_here && entry_here);
      wire [ENTRY_W-1:0] column_wdata = initializing ? {ENTRY_W{1'b0}} : write_word;

      wire nru_ce = initializing || lookup_here || touch_here;
      wire nru_we = initializing || (!lookup_here && touch_here);
      wire [NRU_STORE_W-1:0] nru_wdata = initializing ? {NRU_STORE_W{1'b0}} : nru_word;

      for (w = 0; w < WAYS; w = w + 1) begin : g_way
        hyl_sram_sp #(
            .DEPTH       (ROWS),
            .WIDTH       (ENTRY_W),
            .ADDR_W      (ROW_W),
            .READ_LATENCY(1)
        ) u_column (
            .clk  (clk),
            .ce   (column_ce[w]),
            .we   (column_we),
            .addr (row_addr),
            .wdata(column_wdata),
            .rdata(column_rdata[b*BANK_ROW_W+w*ENTRY_W+:ENTRY_W])
        );
      end

      hyl_sram_sp #(
          .DEPTH       (ROWS),
          .WIDTH       (NRU_STORE_W),
          .ADDR_W      (ROW_W),
          .READ_LATENCY(1)
      ) u_nru (
          .clk  (clk),
          .ce   (nru_ce),
          .we   (nru_we),
          .addr (row_addr),
          .wdata(nru_wdata),
          .rdata(nru_rdata[b*NRU_STORE_W+:NRU_STORE_W])
      );
    end
  endgenerate

  // Compare and victim choice on the bank row
  wire [BANK_ROW_W-1:0] s2_row = column_rdata[s2_bank_reg*BANK_ROW_W+:BANK_ROW_W];
  wire [NRU_STORE_W-1:0] s2_nru_word = nru_rdata[s2_bank_reg*NRU_STORE_W+:NRU_STORE_W];
  wire [WAYS-1:0] s2_nru = s2_nru_word[WAYS-1:0];

  reg [WAYS-1:0] s2_way_valid;
  reg [WAYS-1:0] s2_hits;
  reg [WAY_W-1:0] s2_hit_way;
  reg [ENTRY_W-1:0] s2_hit_entry;
  integer way;

  always @(*) begin
    s2_hit_way   = {WAY_W{1'b0}};
    s2_hit_entry = {ENTRY_W{1'b0}};
    for (way = 0; way < WAYS; way = way + 1) begin
      s2_way_valid[way] = |s2_row[way*ENTRY_W+F_VECTOR+:CORES];
      s2_hits[way] = s2_way_valid[way] && (s2_row[way*ENTRY_W+:TAG_W] == s2_tag_reg);
      s2_hit_way = s2_hit_way | ({WAY_W{s2_hits[way]}} & way[WAY_W-1:0]);
      s2_hit_entry = s2_hit_entry | ({ENTRY_W{s2_hits[way]}} & s2_row[way*ENTRY_W+:ENTRY_W]);
    end
  end

  // An invalid way is taken first, then the first way not recently used.
  // When every unlocked way is marked, the first unlocked way goes.
  wire [WAYS-1:0] s2_candidates = ~s2_locked_reg;
  wire [WAYS-1:0] s2_free = s2_candidates & ~s2_way_valid;
  wire [WAYS-1:0] s2_unused = s2_candidates & ~s2_nru;
  wire s2_free_found = |s2_free;
  wire s2_unused_found = |s2_unused;
  wire [WAY_W-1:0] s2_first_free = first_way(s2_free);
  wire [WAY_W-1:0] s2_first_unused = first_way(s2_unused);
  wire [WAY_W-1:0] s2_first_candidate = first_way(s2_candidates);
  wire [WAY_W-1:0] s2_victim_way = s2_free_found ? s2_first_free :
      s2_unused_found ? s2_first_unused : s2_first_candidate;

  // Row for the caller's matching against the LLC row
  genvar r;
  generate
    for (r = 0; r < WAYS; r = r + 1) begin : g_row
      assign row_tag[r*TAG_W+:TAG_W] = s2_row[r*ENTRY_W+:TAG_W];
      assign row_excl[r] = s2_row[r*ENTRY_W+F_EXCL];
    end
  endgenerate

  assign row_valid      = s2_way_valid;
  assign row_victim_way = s2_victim_way;

  // Lookup pipeline
  always @(posedge clk) begin
    if (rst) begin
      s2_valid_reg     <= 1'b0;
      hit_reg          <= 1'b0;
      hit_locked_reg   <= 1'b0;
      free_found_reg   <= 1'b0;
      victim_found_reg <= 1'b0;
    end else begin
      s2_valid_reg     <= lookup_valid;
      hit_reg          <= s2_valid_reg && (|s2_hits);
      hit_locked_reg   <= s2_valid_reg && (|(s2_hits & s2_locked_reg));
      free_found_reg   <= s2_valid_reg && s2_free_found;
      victim_found_reg <= s2_valid_reg && (|s2_candidates);
    end
  end

  always @(posedge clk) begin
    s2_bank_reg    <= lookup_set[1:0];
    s2_tag_reg     <= lookup_tag;
    s2_locked_reg  <= lookup_locked;

    hit_way_reg    <= s2_hit_way;
    hit_vector_reg <= s2_hit_entry[F_VECTOR+:CORES];
    hit_excl_reg   <= s2_hit_entry[F_EXCL];
    hit_fwd_reg    <= s2_hit_entry[F_FWD+:CORE_W];
    victim_way_reg <= s2_victim_way;
    d_nru_reg      <= s2_nru;

    w_nru_reg      <= d_nru_reg;
  end

  assign hit          = hit_reg;
  assign hit_way      = hit_way_reg;
  assign hit_locked   = hit_locked_reg;
  assign hit_vector   = hit_vector_reg;
  assign hit_excl     = hit_excl_reg;
  assign hit_fwd      = hit_fwd_reg;
  assign free_found   = free_found_reg;
  assign victim_found = victim_found_reg;
  assign victim_way   = victim_way_reg;

  // Victim re-read
  wire [BANK_ROW_W-1:0] reread_row = column_rdata[reread_bank_reg*BANK_ROW_W+:BANK_ROW_W];
  reg [ENTRY_W-1:0] reread_entry;
  integer column;

  // Ways past the last read as zeros
  always @(*) begin
    reread_entry = {ENTRY_W{1'b0}};
    for (column = 0; column < WAYS; column = column + 1) begin
      reread_entry = reread_entry |
          ({ENTRY_W{reread_way_reg == column[WAY_W-1:0]}} & reread_row[column*ENTRY_W+:ENTRY_W]);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      reread_pending_reg <= 1'b0;
    end else begin
      reread_pending_reg <= write_reread && !write_entry;
    end
  end

  always @(posedge clk) begin
    reread_bank_reg <= write_set[1:0];
    reread_way_reg  <= write_way;
    if (reread_pending_reg) begin
      reread_tag_reg    <= reread_entry[TAG_W-1:0];
      reread_vector_reg <= reread_entry[F_VECTOR+:CORES];
      reread_excl_reg   <= reread_entry[F_EXCL];
    end
  end

  assign reread_tag          = reread_tag_reg;
  assign reread_vector       = reread_vector_reg;
  assign reread_excl         = reread_excl_reg;
  assign reread_early_tag    = reread_entry[TAG_W-1:0];
  assign reread_early_vector = reread_entry[F_VECTOR+:CORES];

  // Forwarder of the victim and NRU padding are not read back
  wire unused_ok = &{1'b0, reread_entry[F_FWD+:CORE_W], s2_nru_word};

endmodule
