`include "hyl_defs.vh"

// Front of the tag pipeline. The arbiter's candidate index selects the line
// and kind of the new pass, which enter the S1 registers, and in S1 we form
// the lock mask of the pass's set, its set waiters and the ways its class may
// take. Scans carry their way and array above the set in the line register.
module hyl_tag_front #(
    parameter INCLUSIVE = 1,
    parameter SET_W = `HYL_SET_W
) (
    input wire clk,
    input wire rst,

    // Arbitration result
    input wire                                                 arb_valid,
    input wire [                                `HYL_ID_W-1:0] arb_id,
    input wire                                                 arb_scan,
    input wire                                                 arb_evt,
    input wire [`HYL_PASS_W*(`HYL_ENTRIES+`HYL_NUM_CORES)-1:0] req_kind,
    input wire [`HYL_LINE_W*(`HYL_ENTRIES+`HYL_NUM_CORES)-1:0] req_line,
    input wire [            (`HYL_ENTRIES+`HYL_NUM_CORES)-1:0] req_set_member,
    input wire [          5*(`HYL_ENTRIES+`HYL_NUM_CORES)-1:0] req_front_class,
    input wire [                             `HYL_ENTRIES-1:0] ent_holds,
    input wire [                  `HYL_WAY_W*`HYL_ENTRIES-1:0] ent_way,
    input wire [                                    SET_W-1:0] s_scan_set,
    input wire [                               `HYL_WAY_W-1:0] s_scan_way,
    input wire                                                 s_scan_filter,

    // Tracker's view of the entry in S1
    input wire [                 2:0] s1_op,
    input wire [      `HYL_COS_W-1:0] s1_cos,
    input wire [       `HYL_WAYS-1:0] s1_writer_locked,
    input wire [`HYL_COS_MASKS_W-1:0] cfg_cos_masks,
    input wire [       `HYL_WAYS-1:0] cfg_io_mask,

    input wire             rel_valid,
    input wire [SET_W-1:0] rel_set,
    input wire             mask_update,

    // Pass in S1
    output wire                   s1_stage_valid,
    output wire                   s1_valid,
    output wire [  `HYL_ID_W-1:0] s1_id,
    output wire [`HYL_PASS_W-1:0] s1_kind,
    output wire [`HYL_LINE_W-1:0] s1_line,
    output wire                   s1_evt,
    output wire [  `HYL_WAYS-1:0] s1_locked,
    output wire [  `HYL_WAYS-1:0] s1_allowed,
    output wire                   s1_set_members
);

  localparam SCAN_WAY_LSB = `HYL_SCAN_WAY_LSB(SET_W);
  localparam SCAN_FILTER_BIT = `HYL_SCAN_FILTER_BIT(SET_W);

  localparam [`HYL_PASS_W-1:0] KIND_SCAN = `HYL_PASS_SCAN;
  localparam PASS_SOURCES = `HYL_ENTRIES + `HYL_NUM_CORES;

  reg s1_valid_reg;
  reg s1_held_evt_reg;
  reg [`HYL_ID_W-1:0] s1_id_reg;
  reg [`HYL_PASS_W-1:0] s1_kind_reg;
  reg [`HYL_LINE_W-1:0] s1_line_reg;

  // Candidate's line and kind through the decode of its index, one OR
  // reduction per bit. The grant does not steer this mux, and s1_valid_reg
  // alone says whether the pass entered.
  wire [PASS_SOURCES-1:0] arb_hot;
  wire [`HYL_LINE_W-1:0] arb_line;
  wire [`HYL_PASS_W-1:0] arb_kind;
  wire [`HYL_LINE_W-1:0] scan_line;
  assign scan_line[SET_W-1:0] = s_scan_set;
  assign scan_line[SCAN_WAY_LSB+:`HYL_WAY_W] = s_scan_way;
  assign scan_line[SCAN_FILTER_BIT] = s_scan_filter && (INCLUSIVE == 0);
  assign scan_line[`HYL_LINE_W-1:SCAN_FILTER_BIT+1] = {(`HYL_LINE_W - SCAN_FILTER_BIT - 1) {1'b0}};

  genvar g;
  genvar field_bit;
  generate
    for (g = 0; g < PASS_SOURCES; g = g + 1) begin : g_hot
      localparam [`HYL_ID_W-1:0] ID = g;
      assign arb_hot[g] = arb_id == ID;
    end

    for (field_bit = 0; field_bit < `HYL_LINE_W; field_bit = field_bit + 1) begin : g_line_bit
      wire [PASS_SOURCES-1:0] column;
      for (g = 0; g < PASS_SOURCES; g = g + 1) begin : g_source
        assign column[g] = req_line[g*`HYL_LINE_W+field_bit];
      end
      assign arb_line[field_bit] = (|(arb_hot & column)) || (arb_scan && scan_line[field_bit]);
    end

    for (field_bit = 0; field_bit < `HYL_PASS_W; field_bit = field_bit + 1) begin : g_kind_bit
      wire [PASS_SOURCES-1:0] column;
      for (g = 0; g < PASS_SOURCES; g = g + 1) begin : g_source
        assign column[g] = req_kind[g*`HYL_PASS_W+field_bit];
      end
      assign arb_kind[field_bit] = (|(arb_hot & column)) || (arb_scan && KIND_SCAN[field_bit]);
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      s1_valid_reg    <= 1'b0;
      s1_held_evt_reg <= 1'b0;
    end else begin
      s1_valid_reg    <= arb_valid;
      s1_held_evt_reg <= arb_valid && arb_evt;
    end
  end

  always @(posedge clk) begin
    s1_id_reg   <= arb_id;
    s1_kind_reg <= arb_kind;
    s1_line_reg <= arb_line;
  end

  // Lock mask and set waiters of the pass's set. The non-inclusive build
  // leaves out the pass's own entry, which may come back holding a way.
  wire [SET_W-1:0] s1_set = s1_line_reg[SET_W-1:0];
  reg [`HYL_WAYS-1:0] locked;
  reg members;
  reg [4:0] front_classes;
  integer ent;

  always @(*) begin
    locked = s1_writer_locked;
    for (ent = 0; ent < `HYL_ENTRIES; ent = ent + 1) begin
      if (ent_holds[ent] && (req_line[ent*`HYL_LINE_W+:SET_W] == s1_set) &&
          ((INCLUSIVE != 0) || (ent[`HYL_ID_W-1:0] != s1_id_reg))) begin
        locked[ent_way[ent*`HYL_WAY_W+:`HYL_WAY_W]] = 1'b1;
      end
    end
    members = 1'b0;
    front_classes = 5'd0;
    for (ent = 0; ent < PASS_SOURCES; ent = ent + 1) begin
      if (req_line[ent*`HYL_LINE_W+:SET_W] == s1_set) begin
        if (req_set_member[ent]) begin
          members = 1'b1;
        end
        if (ent[`HYL_ID_W-1:0] != s1_id_reg) begin
          front_classes = front_classes | req_front_class[ent*5+:5];
        end
      end
    end
  end

  assign s1_locked = locked;
  assign s1_set_members = members;

  // An I/O write that misses may only take a way of the I/O mask. The ways
  // that the set's front entry may take stay out while it waits for a
  // writeback buffer entry or a snoop queue place, with the masks of now,
  // except the way that the pass's own entry holds already.
  wire s1_io_write = s1_op[2] && (s1_op[1:0] != 2'b00);
  wire [`HYL_WAYS-1:0] front_ways = ({`HYL_WAYS{front_classes[0]}} & cfg_cos_masks[0+:`HYL_WAYS]) |
      ({`HYL_WAYS{front_classes[1]}} & cfg_cos_masks[`HYL_WAYS+:`HYL_WAYS]) |
      ({`HYL_WAYS{front_classes[2]}} & cfg_cos_masks[2*`HYL_WAYS+:`HYL_WAYS]) |
      ({`HYL_WAYS{front_classes[3]}} & cfg_cos_masks[3*`HYL_WAYS+:`HYL_WAYS]) |
      ({`HYL_WAYS{front_classes[4]}} & cfg_io_mask);
  wire [`HYL_ENTRIES-1:0] s1_entry_hot = {{(`HYL_ENTRIES - 1) {1'b0}}, !s1_id_reg[`HYL_ID_W-1]} <<
      s1_id_reg[`HYL_ENTRY_W-1:0];
  reg [`HYL_WAYS-1:0] own_way;
  integer holder;
  always @(*) begin
    own_way = {`HYL_WAYS{1'b0}};
    for (holder = 0; holder < `HYL_ENTRIES; holder = holder + 1) begin
      if (s1_entry_hot[holder] && ent_holds[holder]) begin
        own_way[ent_way[holder*`HYL_WAY_W+:`HYL_WAY_W]] = 1'b1;
      end
    end
  end
  assign s1_allowed = (s1_io_write ? cfg_io_mask : cfg_cos_masks[s1_cos*`HYL_WAYS+:`HYL_WAYS]) &
      ~(front_ways & ~own_way);

  // A wake event met while the pass was the arbiter's candidate counts too
  assign s1_evt = s1_held_evt_reg || mask_update || (rel_valid && (rel_set == s1_set));

  // Scans are not the tracker's passes
  assign s1_stage_valid = s1_valid_reg;
  assign s1_valid = s1_valid_reg && (s1_kind_reg != `HYL_PASS_SCAN);
  assign s1_id = s1_id_reg;
  assign s1_kind = s1_kind_reg;
  assign s1_line = s1_line_reg;

endmodule
