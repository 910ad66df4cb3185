`include "hyl_defs.vh"

// Action table of the non-inclusive build, where presence comes from the
// snoop filter. A request takes a filter way (a hit, a free way, or a victim
// that it back-invalidates), snoops the line's holders, and when the line is
// absent fills the LLC from their data or else from memory, one tracker phase
// per step, with the entry's filter state telling a pass which step it ends.
// A miss with a filter victim overlaps its memory read with the SnpInv, and
// the victim's dirty data goes to memory or, in a home pass, into the
// victim's own LLC way. A maintenance transaction holds the line's LLC way
// and filter way while its holders answer.
module hyl_filter_actions (
    // Pass at decide
    input wire [   `HYL_PASS_W-1:0] d_kind,
    input wire [               2:0] d_op,
    input wire [  `HYL_AGENT_W-1:0] d_agent,
    input wire                      d_head,
    input wire                      d_hit,
    input wire                      d_hit_locked,
    input wire                      d_valid_bit,
    input wire                      d_dirty_bit,
    input wire [`HYL_NUM_CORES-1:0] d_cv,
    input wire                      d_excl,
    input wire [   `HYL_CORE_W-1:0] d_fwd,
    input wire                      d_set_wait,
    input wire                      d_victim_found,
    input wire                      d_vict_valid,
    input wire                      d_vict_dirty,
    input wire                      d_snp_data,
    input wire                      d_snp_dirty,
    input wire                      d_snp_kept,
    input wire                      d_comp_mode,
    input wire                      d_fill_err,

    // Filter lookup, the entry's filter state and the victim writer
    input wire       d_sf_hit,
    input wire       d_sf_hit_locked,
    input wire       d_sf_free,
    input wire       d_sf_victim,
    input wire       d_sf_vict_excl,
    input wire       d_sf_vict_in_llc,
    input wire       d_sf_vict_busy,
    input wire       d_sf_vict_at_fill,
    input wire       d_sf_own_in_llc,
    input wire [1:0] d_sf_state,
    input wire       d_busy,
    input wire       d_holds,
    input wire       d_vw_read,
    input wire       d_vw_mine,
    input wire       d_vw_free,
    input wire       d_front_filter,

    output reg  [    `HYL_ACT_W-1:0] a_act,
    output reg  [   `HYL_WAIT_W-1:0] a_reason,
    output reg                       a_retry_ok,
    output reg  [               1:0] a_grant,
    output reg                       a_llc_read,
    output reg                       a_llc_write,
    output reg                       a_deliver,
    output reg                       a_comp,
    output reg                       a_commit,
    output reg                       a_lock,
    output reg                       a_tag_write,
    output reg                       a_tag_new,
    output reg                       a_tag_valid,
    output reg                       a_tag_dirty,
    output wire [`HYL_NUM_CORES-1:0] a_cv,
    output wire                      a_excl,
    output wire [   `HYL_CORE_W-1:0] a_fwd,
    output reg                       a_snoop,
    output reg  [`HYL_NUM_CORES-1:0] a_snp_targets,
    output reg                       a_snp_primary_valid,
    output reg  [   `HYL_CORE_W-1:0] a_snp_primary,
    output reg  [               1:0] a_snp_primary_op,
    output reg  [               3:0] a_snp_count,
    output reg                       a_vict,
    output reg                       a_vict_dirty,
    output reg                       a_need_wb,
    output reg                       a_need_snpq,
    output reg                       a_mem_read,
    output reg                       a_repl_valid,
    output reg  [               1:0] a_repl_op,

    // Filter write, entry state and ways for the write stage
    output reg                       a_sf_write,
    output reg                       a_sf_clear,
    output reg                       a_sf_touch,
    output reg                       a_sf_reread,
    output reg  [               1:0] a_sf_way_sel,
    output reg                       a_sf_state_write,
    output reg  [               1:0] a_sf_state,
    output reg  [               1:0] a_way_sel,
    output wire [`HYL_NUM_CORES-1:0] a_commit_cv,
    output wire                      a_commit_excl,
    output wire                      a_commit_dirty
);

  // Requester and presence
  wire [`HYL_NUM_CORES-1:0] presence = d_sf_hit ? d_cv : {`HYL_NUM_CORES{1'b0}};
  wire presence_excl = d_sf_hit && d_excl;
  wire [`HYL_NUM_CORES-1:0] req_bit;
  wire [`HYL_CORE_W-1:0] req_id;
  wire [`HYL_NUM_CORES-1:0] others;
  wire any_other;
  wire present;
  wire owner_case;
  wire [`HYL_CORE_W-1:0] owner_id;
  wire [3:0] other_count;
  wire is_read_shared;
  wire is_upgrade;
  wire is_writeback;
  wire is_io_read;
  wire is_io_full;
  wire is_io_write;
  wire upgrade_comp;
  wire is_maint;
  wire maint_flush;
  wire maint_snoop;
  wire own_snoop;
  wire [`HYL_NUM_CORES-1:0] own_targets;
  wire own_primary_valid;
  wire [`HYL_CORE_W-1:0] own_primary;
  wire [1:0] own_primary_op;
  wire [3:0] own_count;
  wire maint_primary_valid;
  wire [1:0] maint_primary_op;
  wire [3:0] maint_count;
  wire [1:0] now_grant;
  wire [`HYL_PMODE_W-1:0] now_pmode;
  wire [1:0] shared_grant;
  wire [`HYL_PMODE_W-1:0] shared_pmode;
  wire [1:0] snp_grant;
  wire [`HYL_PMODE_W-1:0] snp_pmode;

  hyl_coh_decode u_decode (
      .agent              (d_agent),
      .op                 (d_op),
      .cv                 (presence),
      .excl               (presence_excl),
      .fwd                (d_fwd),
      .snp_data           (d_snp_data),
      .snp_dirty          (d_snp_dirty),
      .snp_kept           (d_snp_kept),
      .req_bit            (req_bit),
      .req_id             (req_id),
      .others             (others),
      .any_other          (any_other),
      .present            (present),
      .owner_case         (owner_case),
      .owner_id           (owner_id),
      .other_count        (other_count),
      .is_read_shared     (is_read_shared),
      .is_upgrade         (is_upgrade),
      .is_writeback       (is_writeback),
      .is_io_read         (is_io_read),
      .is_io_full         (is_io_full),
      .is_io_write        (is_io_write),
      .upgrade_comp       (upgrade_comp),
      .is_maint           (is_maint),
      .maint_flush        (maint_flush),
      .maint_snoop        (maint_snoop),
      .own_snoop          (own_snoop),
      .own_targets        (own_targets),
      .own_primary_valid  (own_primary_valid),
      .own_primary        (own_primary),
      .own_primary_op     (own_primary_op),
      .own_count          (own_count),
      .maint_primary_valid(maint_primary_valid),
      .maint_primary_op   (maint_primary_op),
      .maint_count        (maint_count),
      .now_grant          (now_grant),
      .now_pmode          (now_pmode),
      .shared_grant       (shared_grant),
      .shared_pmode       (shared_pmode),
      .snp_grant          (snp_grant),
      .snp_pmode          (snp_pmode)
  );

  // A ReadShared takes its grant after snoops through snp_grant
  wire unused_shared = &{1'b0, shared_grant, shared_pmode};

  wire owner_writeback = is_writeback && presence_excl && present;

  // Dirty data of a maintenance transaction goes to memory
  wire maint_wb = (d_hit && d_dirty_bit) || owner_case;

  // The filter entry holds our line, or is a way that this entry owns
  wire owned = d_sf_state != `HYL_SF_NONE;

  // A miss overlaps its memory read with the filter victim's SnpInv unless
  // the victim is outside the LLC, held exclusive, and the way to fill is
  // dirty, because both lines would then go to memory at once. The victim
  // takes a home pass of its own when it is held exclusive in another LLC way
  // (its dirty data goes into that way) or when the fill way is dirty (the
  // fill way's line goes out afterwards through the same buffer entry).
  wire fill_way_dirty = d_vict_valid && d_vict_dirty;
  wire vict_home = !d_sf_vict_at_fill && ((d_sf_vict_in_llc && d_sf_vict_excl) || fill_way_dirty);
  wire overlap = !d_hit && (d_sf_vict_in_llc || !d_sf_vict_excl || !fill_way_dirty);

  // The held way of a miss stays invalid while its snoops are out. A VICT pass
  // that sends a dirty SnpShared answer to memory sets its dirty bit, so the
  // FILL pass that grants leaves the way invalid, as for a line the LLC does
  // not hold.
  wire answer_sent = (d_sf_state == `HYL_SF_REDO) && d_dirty_bit;

  // Presence after the transaction
  reg [`HYL_PMODE_W-1:0] pmode;
  reg err_grant;
  wire [`HYL_NUM_CORES-1:0] mode_cv;
  wire mode_excl;

  hyl_presence u_presence (
      .cv_in       (presence),
      .excl_in     (presence_excl),
      .fwd_in      (d_fwd),
      .requester   (req_bit),
      .requester_id(req_id),
      .mode        (pmode),
      .kept        (d_snp_kept),
      .cv_out      (mode_cv),
      .excl_out    (mode_excl),
      .fwd_out     (a_fwd)
  );

  // Read data with err leaves the requester out, and an entry without
  // holders is never exclusive (an I/O requester has no bit)
  assign a_cv = err_grant ? (mode_cv & ~req_bit) : mode_cv;
  assign a_excl = mode_excl && !err_grant && (a_cv != {`HYL_NUM_CORES{1'b0}});

  assign a_commit_cv = !a_sf_write ? presence : a_sf_clear ? {`HYL_NUM_CORES{1'b0}} : a_cv;
  assign a_commit_excl = !a_sf_write ? presence_excl : !a_sf_clear && a_excl;
  assign a_commit_dirty = a_tag_write ? (a_tag_valid && a_tag_dirty) : (d_hit && d_dirty_bit);

  // Request decision, shared by the first pass and by the passes that come
  // back after a filter eviction
  reg decide;
  reg park;
  reg park_retry;

  always @(*) begin
    a_act               = `HYL_ACT_NOP;
    a_reason            = `HYL_WAIT_SET;
    a_retry_ok          = 1'b0;
    a_grant             = `HYL_GRANT_NONE;
    a_llc_read          = 1'b0;
    a_llc_write         = 1'b0;
    a_deliver           = 1'b0;
    a_comp              = 1'b0;
    a_commit            = 1'b0;
    a_lock              = 1'b0;
    a_tag_write         = 1'b0;
    a_tag_new           = 1'b0;
    a_tag_valid         = d_valid_bit;
    a_tag_dirty         = d_dirty_bit;
    pmode               = `HYL_PMODE_KEEP;
    err_grant           = 1'b0;
    a_snoop             = 1'b0;
    a_snp_targets       = others;
    a_snp_primary_valid = 1'b0;
    a_snp_primary       = owner_id;
    a_snp_primary_op    = `HYL_SNP_INV;
    a_snp_count         = other_count;
    a_vict              = 1'b0;
    a_vict_dirty        = 1'b0;
    a_need_wb           = 1'b0;
    a_need_snpq         = 1'b0;
    a_mem_read          = 1'b0;
    a_repl_valid        = 1'b0;
    a_repl_op           = `HYL_REPL_OP_HIT;
    a_sf_write          = 1'b0;
    a_sf_clear          = 1'b0;
    a_sf_touch          = 1'b0;
    a_sf_reread         = 1'b0;
    a_sf_way_sel        = `HYL_SFW_OWN;
    a_sf_state_write    = 1'b0;
    a_sf_state          = `HYL_SF_OWN;
    a_way_sel           = `HYL_WAYSEL_PASS;
    decide              = 1'b0;
    park                = 1'b0;
    park_retry          = 1'b0;

    case (d_kind)
      `HYL_PASS_REQ: begin
        if (!is_maint) begin
          decide = 1'b1;
        end else if ((d_hit && d_hit_locked) || (d_sf_hit && d_sf_hit_locked)) begin
          a_act      = `HYL_ACT_PARK;
          a_retry_ok = 1'b1;
        end else if (maint_snoop || maint_wb) begin
          a_act               = `HYL_ACT_MISS;
          a_lock              = d_hit;
          a_vict              = 1'b1;
          a_vict_dirty        = d_hit && d_dirty_bit;
          a_need_wb           = maint_wb;
          a_snoop             = maint_snoop;
          a_need_snpq         = maint_snoop;
          a_snp_primary_valid = maint_primary_valid;
          a_snp_primary_op    = maint_primary_op;
          a_snp_count         = maint_count;
          a_sf_state_write    = d_sf_hit;
          a_sf_way_sel        = `HYL_SFW_HIT;
        end else begin
          // Nothing to snoop or write: a flush drops a clean LLC copy at once
          a_act       = `HYL_ACT_GRANT;
          a_commit    = 1'b1;
          a_tag_write = maint_flush && d_hit;
          a_tag_valid = 1'b0;
          a_tag_dirty = 1'b0;
        end
      end

      `HYL_PASS_SNPDONE: begin
        if ((d_sf_state == `HYL_SF_EVICT) && d_comp_mode) begin
          // Home pass of a victim that has answered while the memory read is
          // out. Dirty data moves from the writeback buffer slot into the
          // victim's own LLC way, which stays locked and which no fill
          // replaces, and the filter way becomes the entry's own.
          a_act            = `HYL_ACT_DONE;
          a_sf_write       = 1'b1;
          a_sf_clear       = 1'b1;
          a_llc_write      = d_snp_data && d_snp_dirty;
          a_tag_write      = d_snp_data && d_snp_dirty;
          a_tag_valid      = 1'b1;
          a_tag_dirty      = 1'b1;
          a_way_sel        = `HYL_WAYSEL_HELD;
          a_sf_state_write = 1'b1;
        end else if (d_sf_state == `HYL_SF_EVICT) begin
          // The victim's holders have answered. Dirty data means an exclusive
          // victim whose line sits in the LLC way this pass selected.
          a_sf_state_write = 1'b1;
          if (d_snp_data && d_snp_dirty && !is_read_shared) begin
            // No data slot on this pass: the fill pass places the data
            a_act      = `HYL_ACT_MISS;
            a_lock     = 1'b1;
            a_way_sel  = `HYL_WAYSEL_HELD;
            a_sf_state = `HYL_SF_EVICT;
          end else if (d_snp_data && d_snp_dirty) begin
            a_sf_write  = 1'b1;
            a_sf_clear  = 1'b1;
            a_llc_write = 1'b1;
            a_tag_write = 1'b1;
            a_tag_valid = 1'b1;
            a_tag_dirty = 1'b1;
            a_act       = `HYL_ACT_SNOOP;
            a_snp_count = 4'd0;
            a_lock      = 1'b1;
            a_way_sel   = `HYL_WAYSEL_HELD;
            a_sf_state  = `HYL_SF_REDO;
          end else if (is_io_write) begin
            // The entry was the I/O write's own line, so the pass that decides
            // must look it up again
            a_sf_write  = 1'b1;
            a_sf_clear  = 1'b1;
            a_act       = `HYL_ACT_SNOOP;
            a_snp_count = 4'd0;
            a_lock      = 1'b1;
            a_way_sel   = `HYL_WAYSEL_HELD;
            a_sf_state  = `HYL_SF_REDO;
          end else begin
            a_sf_write = 1'b1;
            a_sf_clear = 1'b1;
            decide     = 1'b1;
          end
        end else if (d_sf_state == `HYL_SF_REDO) begin
          decide = 1'b1;
        end else if (is_io_read) begin
          // SnpOnce answered: the owner's data, the LLC way held, or memory
          a_act     = `HYL_ACT_GRANT;
          a_commit  = 1'b1;
          a_lock    = d_holds;
          a_deliver = d_snp_data;
          if (!d_snp_data && d_holds) begin
            a_llc_read = 1'b1;
          end else if (!d_snp_data) begin
            a_act      = `HYL_ACT_MISS;
            a_commit   = 1'b0;
            a_mem_read = 1'b1;
          end
        end else if (!d_hit && d_holds && is_read_shared && d_snp_data && d_snp_dirty) begin
          // Dirty SnpShared data of a line that the LLC did not hold goes to
          // memory. It is written into the held way, read back into a
          // writeback buffer entry by a VICT pass and sent, and the FILL pass
          // that follows grants from the slot and leaves the way invalid.
          a_act            = `HYL_ACT_MISS;
          a_lock           = 1'b1;
          a_way_sel        = `HYL_WAYSEL_HELD;
          a_llc_write      = 1'b1;
          a_vict           = 1'b1;
          a_vict_dirty     = 1'b1;
          a_need_wb        = 1'b1;
          a_sf_state_write = 1'b1;
          a_sf_state       = `HYL_SF_REDO;
        end else if (!d_hit && d_holds && !(d_snp_data && d_snp_dirty)) begin
          // Clean snoop data fills the held way from the slot in a FILL pass,
          // because this pass has no data write, and without data that pass
          // fills from memory
          a_act            = `HYL_ACT_MISS;
          a_lock           = 1'b1;
          a_way_sel        = `HYL_WAYSEL_HELD;
          a_mem_read       = !d_snp_data;
          a_sf_state_write = 1'b1;
          a_sf_state       = `HYL_SF_REDO;
        end else begin
          // Own snoops answered. Dirty SnpUnique data of a miss goes to the
          // requester alone.
          a_act            = `HYL_ACT_GRANT;
          a_commit         = 1'b1;
          a_lock           = 1'b1;
          a_sf_write       = 1'b1;
          a_sf_touch       = 1'b1;
          a_sf_state_write = 1'b1;
          if (is_upgrade && d_comp_mode) begin
            // The Upgrade may hold no LLC way, so its way is left as it is
            a_lock  = 1'b0;
            a_grant = `HYL_GRANT_E;
            a_comp  = 1'b1;
            pmode   = `HYL_PMODE_EXCL;
          end else begin
            a_deliver  = d_snp_data;
            a_llc_read = !d_snp_data;
            a_grant    = snp_grant;
            pmode      = snp_pmode;
            if (is_read_shared && d_snp_data && d_snp_dirty) begin
              a_llc_write = 1'b1;
              a_tag_write = 1'b1;
              a_tag_valid = 1'b1;
              a_tag_dirty = 1'b1;
            end
          end
        end
      end

      `HYL_PASS_FILL: begin
        a_lock = 1'b1;
        if (is_maint) begin
          // Last pass of a maintenance transaction. A clean puts dirty snoop
          // data into the LLC copy from the writeback buffer slot.
          a_act        = `HYL_ACT_GRANT;
          a_commit     = 1'b1;
          a_lock       = d_holds;
          a_tag_write  = d_holds;
          a_tag_valid  = !maint_flush;
          a_tag_dirty  = 1'b0;
          a_llc_write  = d_holds && !maint_flush && d_snp_data && d_snp_dirty;
          a_sf_write   = maint_flush && d_sf_hit;
          a_sf_clear   = 1'b1;
          a_sf_way_sel = `HYL_SFW_HIT;
        end else if (is_io_read) begin
          a_act     = `HYL_ACT_GRANT;
          a_lock    = 1'b0;
          a_commit  = 1'b1;
          a_deliver = 1'b1;
        end else if (is_io_write && (d_sf_state != `HYL_SF_EVICT)) begin
          // The victim way stays empty and held until IoCommit or IoCancel
          a_act       = `HYL_ACT_GRANT;
          a_comp      = is_io_full;
          a_deliver   = !is_io_full;
          a_tag_write = 1'b1;
          a_tag_valid = 1'b0;
          a_tag_dirty = 1'b0;
        end else if (d_sf_state == `HYL_SF_EVICT) begin
          // The victim is settled: its dirty data either went to memory or
          // comes from this entry's slot into the victim's own LLC way
          a_sf_write       = 1'b1;
          a_sf_clear       = 1'b1;
          a_llc_write      = d_sf_own_in_llc;
          a_tag_write      = d_sf_own_in_llc;
          a_tag_valid      = 1'b1;
          a_tag_dirty      = 1'b1;
          a_act            = `HYL_ACT_SNOOP;
          a_snp_count      = 4'd0;
          a_way_sel        = `HYL_WAYSEL_HELD;
          a_sf_state_write = 1'b1;
          a_sf_state       = `HYL_SF_REDO;
        end else if (own_snoop && (d_sf_state != `HYL_SF_REDO)) begin
          // Own snoops of a miss, once a dirty line in its way has gone to
          // memory. The way takes the line's tag as invalid, so that a dirty
          // SnpShared answer can go to memory through it.
          a_act               = `HYL_ACT_SNOOP;
          a_tag_write         = 1'b1;
          a_tag_new           = 1'b1;
          a_tag_valid         = 1'b0;
          a_tag_dirty         = 1'b0;
          a_snoop             = 1'b1;
          a_need_snpq         = 1'b1;
          a_snp_targets       = own_targets;
          a_snp_primary_valid = own_primary_valid;
          a_snp_primary       = own_primary;
          a_snp_primary_op    = own_primary_op;
          a_snp_count         = own_count;
        end else begin
          // Demand fill and grant, which follows the snoop answers in REDO
          a_act            = `HYL_ACT_GRANT;
          a_commit         = 1'b1;
          a_tag_write      = 1'b1;
          a_tag_new        = 1'b1;
          a_tag_valid      = !d_fill_err && !answer_sent;
          a_tag_dirty      = 1'b0;
          a_llc_write      = !d_fill_err && !answer_sent;
          a_repl_valid     = !d_fill_err && !answer_sent;
          a_repl_op        = `HYL_REPL_OP_FILL;
          a_sf_write       = 1'b1;
          a_sf_touch       = 1'b1;
          a_sf_state_write = 1'b1;
          a_comp           = upgrade_comp;
          a_deliver        = !upgrade_comp;
          err_grant        = !upgrade_comp && d_fill_err;
          if (d_sf_state == `HYL_SF_REDO) begin
            a_grant = err_grant ? `HYL_GRANT_NONE : snp_grant;
            pmode   = snp_pmode;
          end else begin
            a_grant = err_grant ? `HYL_GRANT_NONE : now_grant;
            pmode   = now_pmode;
          end
        end
      end

      `HYL_PASS_VICT: begin
        a_act = `HYL_ACT_DONE;
        if (d_comp_mode) begin
          // Dirty fill way after a home pass. The column is read again beside
          // the data, so the victim stage puts this line, not the filter
          // victim's, on the writeback buffer entry.
          a_act        = `HYL_ACT_MISS;
          a_lock       = 1'b1;
          a_way_sel    = `HYL_WAYSEL_HELD;
          a_vict       = 1'b1;
          a_vict_dirty = 1'b1;
        end else if (d_sf_state == `HYL_SF_REDO) begin
          // Dirty SnpShared answer of a miss on its way to memory
          a_tag_write = 1'b1;
          a_tag_valid = 1'b0;
          a_tag_dirty = 1'b1;
        end
      end

      `HYL_PASS_EVICT: begin
        if (!d_head) begin
          a_act = `HYL_ACT_NOP;
        end else if (d_vw_read) begin
          // This pass lends its data slot to the victim writer, whose line is clean from now
          a_tag_write = 1'b1;
          a_tag_valid = 1'b1;
          a_tag_dirty = 1'b0;
        end else if (d_vw_mine) begin
          a_act = `HYL_ACT_NOP;
        end else if ((d_sf_hit && d_sf_hit_locked) || (owner_writeback && d_hit && d_hit_locked)) begin
          // Held back until the victim's holders have answered from their buffers
          a_act      = `HYL_ACT_PARK;
          a_retry_ok = 1'b1;
        end else if (owner_writeback && !d_hit && d_set_wait) begin
          // Older waiters of the set choose their ways first
          a_act = `HYL_ACT_PARK;
        end else if (owner_writeback && !d_hit && !d_victim_found) begin
          a_act      = `HYL_ACT_PARK;
          a_retry_ok = 1'b1;
        end else if (owner_writeback && !d_hit && d_vict_valid && d_vict_dirty && !d_vw_free) begin
          // The victim writer serves another slot. Its send wakes the set.
          a_act      = `HYL_ACT_PARK;
          a_retry_ok = 1'b1;
        end else if (owner_writeback && !d_hit && d_vict_valid && d_vict_dirty) begin
          // The victim goes to memory first, through the victim writer, which
          // a slot claims by asking for a writeback buffer entry. The write
          // stage parks the slot while none is free or the writer is busy.
          a_need_wb = 1'b1;
          a_way_sel = `HYL_WAYSEL_VICTIM;
        end else begin
          a_act    = `HYL_ACT_GRANT;
          a_commit = 1'b1;
          if (d_sf_hit) begin
            a_sf_write   = 1'b1;
            a_sf_way_sel = `HYL_SFW_HIT;
            pmode        = `HYL_PMODE_REMOVE;
          end
          if (owner_writeback) begin
            a_llc_write = 1'b1;
            a_tag_write = 1'b1;
            a_tag_valid = 1'b1;
            a_tag_dirty = 1'b1;
            if (!d_hit) begin
              a_tag_new    = 1'b1;
              a_way_sel    = `HYL_WAYSEL_VICTIM;
              a_repl_valid = 1'b1;
              a_repl_op    = `HYL_REPL_OP_FILL;
            end
          end
        end
      end

      default: begin
        if (is_io_write) begin
          // IoCommit writes the line dirty into the held way, IoCancel keeps it
          a_act    = `HYL_ACT_GRANT;
          a_comp   = 1'b1;
          a_commit = 1'b1;
          a_lock   = 1'b1;
          if (!d_comp_mode) begin
            a_grant      = `HYL_GRANT_M;
            a_llc_write  = 1'b1;
            a_tag_write  = 1'b1;
            a_tag_new    = 1'b1;
            a_tag_valid  = 1'b1;
            a_tag_dirty  = 1'b1;
            a_repl_valid = 1'b1;
            a_repl_op    = d_valid_bit ? `HYL_REPL_OP_HIT : `HYL_REPL_OP_FILL;
          end
        end else begin
          // Drop the requester after an uncorrectable LLC read
          a_act = `HYL_ACT_DONE;
          if (d_sf_hit) begin
            a_sf_write   = 1'b1;
            a_sf_way_sel = `HYL_SFW_HIT;
            pmode        = `HYL_PMODE_REMOVE;
          end
        end
      end
    endcase

    if (decide) begin
      if ((d_hit && d_hit_locked) || (d_sf_hit && d_sf_hit_locked)) begin
        // The line is a victim being replaced or back-invalidated
        park       = 1'b1;
        park_retry = 1'b1;
      end else if (is_io_read) begin
        // Nothing is allocated. The owner's filter way is held while SnpOnce
        // is out, so no filter victim choice takes it meanwhile.
        if (owner_case) begin
          a_act               = `HYL_ACT_SNOOP;
          a_snoop             = 1'b1;
          a_need_snpq         = 1'b1;
          a_snp_primary_valid = 1'b1;
          a_snp_primary_op    = `HYL_SNP_ONCE;
          a_snp_count         = 4'd1;
          a_lock              = d_hit;
          a_repl_valid        = d_hit;
          a_sf_way_sel        = `HYL_SFW_HIT;
          a_sf_state_write    = 1'b1;
        end else if (d_hit) begin
          a_act        = `HYL_ACT_GRANT;
          a_llc_read   = 1'b1;
          a_commit     = 1'b1;
          a_lock       = 1'b1;
          a_repl_valid = 1'b1;
        end else begin
          // The filter entry is held as well, or a miss to another line could
          // take it as a victim and change its presence while the read is out
          a_act            = `HYL_ACT_MISS;
          a_mem_read       = 1'b1;
          a_sf_way_sel     = `HYL_SFW_HIT;
          a_sf_state_write = d_sf_hit;
        end
      end else if (is_io_write && any_other) begin
        // The I/O write back-invalidates its own filter entry as if it were
        // a victim, holding the hit or the LLC way it will write
        if (!d_hit && d_set_wait && !d_busy) begin
          park = 1'b1;
        end else if (!d_hit && !d_victim_found) begin
          park       = 1'b1;
          park_retry = 1'b1;
        end else begin
          a_lock           = 1'b1;
          a_need_snpq      = 1'b1;
          a_sf_reread      = 1'b1;
          a_sf_way_sel     = `HYL_SFW_HIT;
          a_sf_state_write = 1'b1;
          a_sf_state       = `HYL_SF_EVICT;
          a_way_sel        = d_hit ? `HYL_WAYSEL_PASS : `HYL_WAYSEL_VICTIM;
          if (presence_excl && !d_hit) begin
            // Dirty data of a line outside the LLC goes to memory
            a_act     = `HYL_ACT_MISS;
            a_vict    = 1'b1;
            a_need_wb = 1'b1;
          end else begin
            a_act       = `HYL_ACT_SNOOP;
            a_snp_count = 4'd1;
          end
        end
      end else if (is_io_write) begin
        // No holder left: IoReady or the current line from the hit, or an
        // empty way of the I/O mask first
        if (d_hit) begin
          a_act        = `HYL_ACT_GRANT;
          a_lock       = 1'b1;
          a_repl_valid = 1'b1;
          a_comp       = is_io_full;
          a_llc_read   = !is_io_full;
        end else if (d_set_wait && !d_busy) begin
          park = 1'b1;
        end else if (!d_victim_found) begin
          park       = 1'b1;
          park_retry = 1'b1;
        end else begin
          a_act        = `HYL_ACT_MISS;
          a_lock       = 1'b1;
          a_mem_read   = !is_io_full;
          a_repl_valid = 1'b1;
          a_repl_op    = `HYL_REPL_OP_VICTIM;
          a_vict       = d_vict_valid && d_vict_dirty;
          a_vict_dirty = d_vict_valid && d_vict_dirty;
          a_need_wb    = d_vict_valid && d_vict_dirty;
          a_way_sel    = `HYL_WAYSEL_VICTIM;
        end
      end else if (((((!owned && !d_sf_hit) || !d_hit) && d_set_wait) ||
                    (!owned && !d_sf_hit && d_front_filter)) && !d_busy) begin
        // Older waiters for a way in this set go first. A front entry outside
        // the set's queue holds back the filter ways, which have no class mask.
        park = 1'b1;
      end else if (!owned && !d_sf_hit && !d_sf_free && d_sf_victim) begin
        // Back-invalidate a filter victim first. From this pass on the entry
        // holds its hit or the LLC way it will fill, so it keeps its age among
        // the waiters of the set.
        if ((!d_hit && !d_victim_found) || (d_sf_vict_in_llc && d_sf_vict_busy)) begin
          park       = 1'b1;
          park_retry = 1'b1;
        end else begin
          a_lock           = 1'b1;
          a_need_snpq      = 1'b1;
          a_sf_reread      = 1'b1;
          a_sf_way_sel     = `HYL_SFW_VICTIM;
          a_sf_state_write = 1'b1;
          a_way_sel        = d_hit ? `HYL_WAYSEL_PASS : `HYL_WAYSEL_VICTIM;
          if (overlap) begin
            // Dirty data of a victim in the fill way or outside the LLC goes to
            // memory like an LLC victim's. A victim with a home pass keeps its
            // LLC way locked in `HYL_SF_EVICT, and comp_mode tells the entry to
            // keep the writeback buffer entry for that pass.
            a_act        = `HYL_ACT_MISS;
            a_mem_read   = 1'b1;
            a_repl_valid = 1'b1;
            a_repl_op    = `HYL_REPL_OP_VICTIM;
            a_vict       = 1'b1;
            a_vict_dirty = d_vict_valid && d_vict_dirty;
            a_need_wb    = d_sf_vict_excl || (d_vict_valid && d_vict_dirty);
            a_comp       = vict_home;
            a_sf_state   = vict_home ? `HYL_SF_EVICT : `HYL_SF_OWN;
          end else if (d_sf_vict_excl && !d_sf_vict_in_llc) begin
            // Dirty data of a victim outside the LLC goes to memory
            a_act      = `HYL_ACT_MISS;
            a_vict     = 1'b1;
            a_need_wb  = 1'b1;
            a_sf_state = `HYL_SF_EVICT;
          end else begin
            // The count is replaced when the victim entry is read back
            a_act       = `HYL_ACT_SNOOP;
            a_snp_count = 4'd1;
            a_sf_state  = `HYL_SF_EVICT;
          end
        end
      end else if (!owned && !d_sf_hit && !d_sf_free) begin
        // Every filter way of the set is locked
        park       = 1'b1;
        park_retry = 1'b1;
      end else begin
        a_sf_way_sel = owned ? `HYL_SFW_OWN : d_sf_hit ? `HYL_SFW_HIT : `HYL_SFW_VICTIM;
        if (owned) begin
          // Whatever this pass decides, the entry keeps its way
          a_sf_state_write = 1'b1;
        end
        if (!d_hit && !upgrade_comp) begin
          // A miss whose line cores hold reads no memory here. Its FILL pass
          // sends their snoops, and memory is read only if none brings data.
          // The snoops wait for that pass because a held FILL keeps its way,
          // while a request pass held for a snoop queue place leaves its set's
          // queue. An Upgrade of a present copy needs no data and fills nothing.
          if (!d_victim_found) begin
            park       = 1'b1;
            park_retry = 1'b1;
          end else begin
            a_act            = `HYL_ACT_MISS;
            a_lock           = 1'b1;
            a_mem_read       = !own_snoop;
            a_repl_valid     = 1'b1;
            a_repl_op        = `HYL_REPL_OP_VICTIM;
            a_vict           = d_vict_valid && d_vict_dirty;
            a_vict_dirty     = d_vict_valid && d_vict_dirty;
            a_need_wb        = d_vict_valid && d_vict_dirty;
            a_way_sel        = `HYL_WAYSEL_VICTIM;
            a_sf_state_write = 1'b1;
          end
        end else begin
          a_lock           = d_hit;
          a_repl_valid     = d_hit;
          a_sf_state_write = 1'b1;
          if (own_snoop) begin
            a_act               = `HYL_ACT_SNOOP;
            a_snoop             = 1'b1;
            a_need_snpq         = 1'b1;
            a_comp              = upgrade_comp;
            a_snp_targets       = own_targets;
            a_snp_primary_valid = own_primary_valid;
            a_snp_primary       = own_primary;
            a_snp_primary_op    = own_primary_op;
            a_snp_count         = own_count;
          end else begin
            a_act      = `HYL_ACT_GRANT;
            a_commit   = 1'b1;
            a_sf_write = 1'b1;
            a_sf_clear = 1'b0;
            a_sf_touch = 1'b1;
            a_comp     = upgrade_comp;
            a_llc_read = !upgrade_comp;
            a_grant    = now_grant;
            pmode      = now_pmode;
          end
        end
      end

      // An entry that must wait lets go of its LLC way first, so no parked
      // entry holds a way that another one needs. It comes back to decide.
      if (park && d_holds) begin
        a_act            = `HYL_ACT_SNOOP;
        a_snp_count      = 4'd0;
        a_lock           = 1'b0;
        a_repl_valid     = 1'b0;
        a_sf_state_write = 1'b1;
        a_sf_state       = `HYL_SF_REDO;
      end else if (park) begin
        a_act        = `HYL_ACT_PARK;
        a_retry_ok   = park_retry;
        a_repl_valid = 1'b0;
      end
    end
  end

endmodule
