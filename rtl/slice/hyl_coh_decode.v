`include "hyl_defs.vh"

// Requester, presence and snoop choices that both action tables share. The
// inclusive table passes the LLC tag's presence and the non-inclusive one the
// snoop filter's, and each table picks from these in its own rows.
module hyl_coh_decode (
    input wire [  `HYL_AGENT_W-1:0] agent,
    input wire [               2:0] op,
    input wire [`HYL_NUM_CORES-1:0] cv,
    input wire                      excl,
    input wire [   `HYL_CORE_W-1:0] fwd,
    input wire                      snp_data,
    input wire                      snp_dirty,
    input wire                      snp_kept,

    // Requester and the other holders
    output wire [`HYL_NUM_CORES-1:0] req_bit,
    output wire [   `HYL_CORE_W-1:0] req_id,
    output wire [`HYL_NUM_CORES-1:0] others,
    output wire                      any_other,
    output wire                      present,
    output wire                      owner_case,
    output reg  [   `HYL_CORE_W-1:0] owner_id,
    output reg  [               3:0] other_count,

    // Opcode
    output wire is_read_shared,
    output wire is_upgrade,
    output wire is_writeback,
    output wire is_io_read,
    output wire is_io_full,
    output wire is_io_write,
    output wire upgrade_comp,
    output wire is_maint,
    output wire maint_flush,
    output wire maint_snoop,

    // The request's own snoops
    output wire                      own_snoop,
    output wire [`HYL_NUM_CORES-1:0] own_targets,
    output wire                      own_primary_valid,
    output wire [   `HYL_CORE_W-1:0] own_primary,
    output wire [               1:0] own_primary_op,
    output wire [               3:0] own_count,

    // Snoops of a maintenance transaction
    output wire       maint_primary_valid,
    output wire [1:0] maint_primary_op,
    output wire [3:0] maint_count,

    // Grant and presence mode without snoops, and after them
    output wire [1:0] now_grant,
    output wire [2:0] now_pmode,
    output wire [1:0] shared_grant,
    output wire [2:0] shared_pmode,
    output wire [1:0] snp_grant,
    output wire [2:0] snp_pmode
);

  integer core;

  // Requester and holders
  wire is_core = !agent[`HYL_AGENT_W-1];
  wire [`HYL_NUM_CORES-1:0] fwd_bit = {{(`HYL_NUM_CORES - 1) {1'b0}}, 1'b1} << fwd;
  wire fwd_other = others[fwd];

  assign req_id = agent[`HYL_CORE_W-1:0];
  assign req_bit = is_core ? ({{(`HYL_NUM_CORES - 1) {1'b0}}, 1'b1} << req_id) :
      {`HYL_NUM_CORES{1'b0}};
  assign others = cv & ~req_bit;
  assign any_other = others != {`HYL_NUM_CORES{1'b0}};
  assign present = (cv & req_bit) != {`HYL_NUM_CORES{1'b0}};
  assign owner_case = excl && any_other;

  always @(*) begin
    owner_id    = {`HYL_CORE_W{1'b0}};
    other_count = 4'd0;
    for (core = `HYL_NUM_CORES - 1; core >= 0; core = core - 1) begin
      if (others[core]) begin
        owner_id    = core[`HYL_CORE_W-1:0];
        other_count = other_count + 1'b1;
      end
    end
  end

  // Opcode
  assign is_read_shared = op == `HYL_REQ_READ_SHARED;
  assign is_upgrade = op == `HYL_REQ_UPGRADE;
  assign is_writeback = op[1:0] == `HYL_URSP_WRITE_BACK;
  assign is_io_read = op == `HYL_REQ_IO_READ;
  assign is_io_full = op == `HYL_REQ_IO_WRITE_FULL;
  assign is_io_write = is_io_full || (op == `HYL_REQ_IO_WRITE_PART);
  assign upgrade_comp = is_upgrade && present;

  // Maintenance: a clean snoops an exclusive owner with SnpOnce, a flush
  // invalidates every holder
  assign is_maint = agent == `HYL_MAINT_AGENT;
  assign maint_flush = op == `HYL_REQ_MAINT_FLUSH;
  assign maint_snoop = maint_flush ? any_other : owner_case;
  assign maint_primary_valid = !maint_flush;
  assign maint_primary_op = maint_flush ? `HYL_SNP_INV : `HYL_SNP_ONCE;
  assign maint_count = maint_snoop ? other_count : 4'd0;

  // Own snoops: SnpShared to the owner or forwarder, SnpInv to every other
  // holder of an Upgrade, and otherwise SnpUnique with the owner's or the
  // forwarder's copy as the one that may carry data
  assign own_snoop = upgrade_comp ? any_other :
      is_read_shared ? (owner_case || (any_other && fwd_other)) : any_other;
  assign own_targets = (is_read_shared && !owner_case) ? (others & fwd_bit) : others;
  assign own_primary_valid = is_read_shared || (!upgrade_comp && (excl || fwd_other));
  assign own_primary = is_read_shared ? (owner_case ? owner_id : fwd) :
      (upgrade_comp || excl) ? owner_id : fwd;
  assign own_primary_op = is_read_shared ? `HYL_SNP_SHARED :
      upgrade_comp ? `HYL_SNP_INV : `HYL_SNP_UNIQUE;
  assign own_count = is_read_shared ? 4'd1 : other_count;

  // Grants
  assign now_grant = (is_read_shared && any_other) ? `HYL_GRANT_F : `HYL_GRANT_E;
  assign now_pmode = is_read_shared ? `HYL_PMODE_SHARE : `HYL_PMODE_EXCL;
  assign shared_grant = (owner_case && !snp_kept) ? `HYL_GRANT_E : `HYL_GRANT_F;
  assign shared_pmode = owner_case ? `HYL_PMODE_OWNER_SHARE : `HYL_PMODE_SHARE;
  assign snp_grant = is_read_shared ? shared_grant :
      (snp_data && snp_dirty) ? `HYL_GRANT_M : `HYL_GRANT_E;
  assign snp_pmode = is_read_shared ? shared_pmode : `HYL_PMODE_EXCL;

endmodule
