`include "hyl_defs.vh"

// Coherence decisions and snoop fan-out. The decide stage of the tag pipeline
// hands us the request, the line's LLC state and presence, and the entry's
// snoop or memory results, and we return the action: grant now, snoop first,
// miss with a victim, or park. Snoop jobs wait in a four-deep queue that the
// pipeline reserves at its write stage, and leave one snoop message per cycle.
module hyl_coh_engine #(
    parameter [`HYL_SLICE_W-1:0] SLICE_ID  = 0,
    parameter INCLUSIVE = 1
) (
    input wire clk,
    input wire rst,

    // Decide stage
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
    input wire                      d_vict_empty,
    input wire                      d_vict_excl,
    input wire                      d_snp_data,
    input wire                      d_snp_dirty,
    input wire                      d_snp_kept,
    input wire                      d_comp_mode,
    input wire                      d_fill_err,

    // Snoop filter view of the non-inclusive build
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

    // Filter actions of the non-inclusive build
    output wire                      a_sf_write,
    output wire                      a_sf_clear,
    output wire                      a_sf_touch,
    output wire                      a_sf_reread,
    output wire [               1:0] a_sf_way_sel,
    output wire                      a_sf_state_write,
    output wire [               1:0] a_sf_state,
    output wire [               1:0] a_way_sel,
    output wire [`HYL_NUM_CORES-1:0] a_commit_cv,
    output wire                      a_commit_excl,
    output wire                      a_commit_dirty,

    // Snoop jobs: own snoops from the write stage, back-invalidations from the victim stage
    input  wire                      snpq_take,
    output wire                      snpq_avail,
    input  wire                      job0_valid,
    input  wire [`HYL_NUM_CORES-1:0] job0_targets,
    input  wire                      job0_primary_valid,
    input  wire [   `HYL_CORE_W-1:0] job0_primary,
    input  wire [               1:0] job0_primary_op,
    input  wire [   `HYL_LINE_W-1:0] job0_line,
    input  wire [  `HYL_ENTRY_W-1:0] job0_entry,
    input  wire                      job1_valid,
    input  wire [`HYL_NUM_CORES-1:0] job1_targets,
    input  wire [   `HYL_LINE_W-1:0] job1_line,
    input  wire [  `HYL_ENTRY_W-1:0] job1_entry,

    output wire                              m_snp_valid,
    input  wire                              m_snp_ready,
    output wire [`HYL_CORE_W+`HYL_SNP_W-1:0] m_snp_flit,
    output wire                              snoop_sent
);

  localparam QUEUE_DEPTH = 4;
  localparam JOB_W = `HYL_NUM_CORES + 1 + `HYL_CORE_W + 2 + `HYL_LINE_W + `HYL_ENTRY_W;
  localparam [2:0] QUEUE_FULL = 3'd4;

  integer core;

  generate
    if (INCLUSIVE != 0) begin : g_inclusive_table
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
          .cv                 (d_cv),
          .excl               (d_excl),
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

      // Dirty data of a maintenance transaction goes to memory
      wire maint_wb = d_dirty_bit || owner_case;

      // Presence after the transaction
      reg [`HYL_PMODE_W-1:0] pmode;

      hyl_presence u_presence (
          .cv_in       (d_cv),
          .excl_in     (d_excl),
          .fwd_in      (d_fwd),
          .requester   (req_bit),
          .requester_id(req_id),
          .mode        (pmode),
          .kept        (d_snp_kept),
          .cv_out      (a_cv),
          .excl_out    (a_excl),
          .fwd_out     (a_fwd)
      );

      // Action table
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

        case (d_kind)
          `HYL_PASS_REQ: begin
            if (d_hit && d_hit_locked) begin
              // The line is a victim being replaced or back-invalidated
              a_act      = `HYL_ACT_PARK;
              a_retry_ok = 1'b1;
            end else if (is_maint) begin
              // The way is held like a victim's while its holders answer and
              // its dirty data reaches the writeback buffer
              a_act    = `HYL_ACT_GRANT;
              a_commit = 1'b1;
              if (d_hit && (maint_snoop || maint_wb)) begin
                a_act               = `HYL_ACT_MISS;
                a_commit            = 1'b0;
                a_lock              = 1'b1;
                a_vict              = 1'b1;
                a_vict_dirty        = d_dirty_bit;
                a_need_wb           = maint_wb;
                a_snoop             = maint_snoop;
                a_need_snpq         = maint_snoop;
                a_snp_primary_valid = maint_primary_valid;
                a_snp_primary_op    = maint_primary_op;
                a_snp_count         = maint_count;
              end else if (d_hit) begin
                a_tag_write = 1'b1;
                a_tag_valid = !maint_flush;
                a_tag_dirty = 1'b0;
              end
            end else if (d_hit) begin
              a_lock       = 1'b1;
              a_repl_valid = 1'b1;
              if (is_io_read) begin
                if (owner_case) begin
                  a_act               = `HYL_ACT_SNOOP;
                  a_snoop             = 1'b1;
                  a_need_snpq         = 1'b1;
                  a_snp_primary_valid = 1'b1;
                  a_snp_primary_op    = `HYL_SNP_ONCE;
                  a_snp_count         = 4'd1;
                end else begin
                  a_act       = `HYL_ACT_GRANT;
                  a_llc_read  = 1'b1;
                  a_commit    = 1'b1;
                  a_tag_write = 1'b1;
                end
              end else if (is_io_write) begin
                // SnpInv to every holder, then IoReady or the current line
                if (any_other) begin
                  a_act       = `HYL_ACT_SNOOP;
                  a_snoop     = 1'b1;
                  a_need_snpq = 1'b1;
                end else begin
                  a_act      = `HYL_ACT_GRANT;
                  a_comp     = is_io_full;
                  a_llc_read = !is_io_full;
                end
              end else if (own_snoop) begin
                // An Upgrade of a present copy is answered with Comp after its snoops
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
                a_act       = `HYL_ACT_GRANT;
                a_grant     = now_grant;
                a_comp      = upgrade_comp;
                a_llc_read  = !upgrade_comp;
                a_commit    = 1'b1;
                a_tag_write = 1'b1;
                pmode       = now_pmode;
              end
            end else if (is_io_read) begin
              // No core holds a line the LLC misses, and an I/O read allocates nothing
              a_act      = `HYL_ACT_MISS;
              a_mem_read = 1'b1;
            end else if (d_set_wait) begin
              // Older waiters for a way in this set go first
              a_act = `HYL_ACT_PARK;
            end else if (!d_victim_found) begin
              a_act      = `HYL_ACT_PARK;
              a_retry_ok = 1'b1;
            end else begin
              a_act        = `HYL_ACT_MISS;
              a_lock       = 1'b1;
              a_mem_read   = !is_io_full;
              a_repl_valid = 1'b1;
              a_repl_op    = `HYL_REPL_OP_VICTIM;
              a_vict       = d_vict_valid && (d_vict_dirty || !d_vict_empty);
              a_vict_dirty = d_vict_valid && d_vict_dirty;
              a_need_wb    = d_vict_valid && (d_vict_dirty || (!d_vict_empty && d_vict_excl));
              a_need_snpq  = d_vict_valid && !d_vict_empty;
            end
          end

          `HYL_PASS_EVICT: begin
            if (!d_head) begin
              a_act = `HYL_ACT_NOP;
            end else if (d_hit && d_hit_locked) begin
              // Held back until the victim's holders have answered from their buffers
              a_act      = `HYL_ACT_PARK;
              a_retry_ok = 1'b1;
            end else begin
              a_act    = `HYL_ACT_GRANT;
              a_commit = 1'b1;
              if (d_hit) begin
                a_tag_write = 1'b1;
                pmode       = `HYL_PMODE_REMOVE;
                if (is_writeback && d_excl && present) begin
                  a_llc_write = 1'b1;
                  a_tag_dirty = 1'b1;
                end
              end
            end
          end

          `HYL_PASS_SNPDONE: begin
            a_act       = `HYL_ACT_GRANT;
            a_commit    = 1'b1;
            a_lock      = 1'b1;
            a_tag_write = 1'b1;
            if (is_io_read) begin
              // SnpOnce leaves state and presence as they were
              a_deliver  = d_snp_data;
              a_llc_read = !d_snp_data;
            end else if (is_io_write) begin
              // Dirty data goes into the LLC before the answer, so IoCancel loses nothing
              a_commit   = 1'b0;
              pmode      = `HYL_PMODE_CLEAR;
              a_comp     = is_io_full;
              a_deliver  = !is_io_full && d_snp_data;
              a_llc_read = !is_io_full && !d_snp_data;
              if (d_snp_data && d_snp_dirty) begin
                a_llc_write = 1'b1;
                a_tag_dirty = 1'b1;
              end
            end else if (is_upgrade && d_comp_mode) begin
              a_grant = `HYL_GRANT_E;
              a_comp  = 1'b1;
              pmode   = `HYL_PMODE_EXCL;
            end else begin
              // Dirty SnpShared data stays in the LLC, dirty SnpUnique data goes to the requester in M
              a_deliver  = d_snp_data;
              a_llc_read = !d_snp_data;
              a_grant    = snp_grant;
              pmode      = snp_pmode;
              if (is_read_shared && d_snp_data && d_snp_dirty) begin
                a_llc_write = 1'b1;
                a_tag_dirty = 1'b1;
              end
            end
          end

          `HYL_PASS_FILL: begin
            a_act = `HYL_ACT_GRANT;
            if (is_maint) begin
              // Last pass of a maintenance transaction. A clean puts dirty
              // snoop data into its LLC copy from the writeback buffer slot.
              a_commit    = 1'b1;
              a_lock      = 1'b1;
              a_tag_write = 1'b1;
              a_tag_valid = !maint_flush;
              a_tag_dirty = 1'b0;
              a_llc_write = !maint_flush && d_snp_data && d_snp_dirty;
            end else if (is_io_read) begin
              a_commit  = 1'b1;
              a_deliver = 1'b1;
            end else if (is_io_write) begin
              // The victim way stays empty and held until IoCommit or IoCancel
              a_lock      = 1'b1;
              a_comp      = is_io_full;
              a_deliver   = !is_io_full;
              a_tag_write = 1'b1;
              a_tag_valid = 1'b0;
              a_tag_dirty = 1'b0;
              pmode       = `HYL_PMODE_CLEAR;
            end else begin
              a_commit     = 1'b1;
              a_lock       = 1'b1;
              a_deliver    = 1'b1;
              a_tag_write  = 1'b1;
              a_tag_new    = 1'b1;
              a_tag_valid  = !d_fill_err;
              a_tag_dirty  = 1'b0;
              a_llc_write  = !d_fill_err;
              a_grant      = d_fill_err ? `HYL_GRANT_NONE : `HYL_GRANT_E;
              a_repl_valid = !d_fill_err;
              a_repl_op    = `HYL_REPL_OP_FILL;
              pmode        = `HYL_PMODE_EXCL;
            end
          end

          `HYL_PASS_VICT: begin
            a_act = `HYL_ACT_DONE;
          end

          default: begin
            if (is_io_write) begin
              // IoCommit writes the line dirty into the held way, IoCancel keeps it
              a_act       = `HYL_ACT_GRANT;
              a_comp      = 1'b1;
              a_commit    = 1'b1;
              a_lock      = 1'b1;
              a_tag_write = 1'b1;
              pmode       = `HYL_PMODE_CLEAR;
              if (!d_comp_mode) begin
                a_grant      = `HYL_GRANT_M;
                a_llc_write  = 1'b1;
                a_tag_new    = 1'b1;
                a_tag_valid  = 1'b1;
                a_tag_dirty  = 1'b1;
                a_repl_valid = 1'b1;
                a_repl_op    = d_valid_bit ? `HYL_REPL_OP_HIT : `HYL_REPL_OP_FILL;
              end
            end else begin
              // Drop the requester after an uncorrectable LLC read
              a_act       = `HYL_ACT_DONE;
              a_tag_write = 1'b1;
              pmode       = `HYL_PMODE_REMOVE;
            end
          end
        endcase
      end

      assign a_sf_write       = 1'b0;
      assign a_sf_clear       = 1'b0;
      assign a_sf_touch       = 1'b0;
      assign a_sf_reread      = 1'b0;
      assign a_sf_way_sel     = 2'd0;
      assign a_sf_state_write = 1'b0;
      assign a_sf_state       = 2'd0;
      assign a_way_sel        = 2'd0;
      assign a_commit_cv      = {`HYL_NUM_CORES{1'b0}};
      assign a_commit_excl    = 1'b0;
      assign a_commit_dirty   = 1'b0;

      wire unused_decode = &{1'b0, shared_grant, shared_pmode};
      wire unused_filter = &{
        1'b0,
        d_sf_hit,
        d_sf_hit_locked,
        d_sf_free,
        d_sf_victim,
        d_sf_vict_excl,
        d_sf_vict_in_llc,
        d_sf_vict_busy,
        d_sf_vict_at_fill,
        d_sf_own_in_llc,
        d_sf_state,
        d_busy,
        d_holds,
        d_vw_read,
        d_vw_mine,
        d_vw_free,
        d_front_filter
      };
    end else begin : g_filter_table
      wire [    `HYL_ACT_W-1:0] f_act;
      wire [   `HYL_WAIT_W-1:0] f_reason;
      wire                      f_retry_ok;
      wire [               1:0] f_grant;
      wire                      f_llc_read;
      wire                      f_llc_write;
      wire                      f_deliver;
      wire                      f_comp;
      wire                      f_commit;
      wire                      f_lock;
      wire                      f_tag_write;
      wire                      f_tag_new;
      wire                      f_tag_valid;
      wire                      f_tag_dirty;
      wire                      f_snoop;
      wire [`HYL_NUM_CORES-1:0] f_snp_targets;
      wire                      f_snp_primary_valid;
      wire [   `HYL_CORE_W-1:0] f_snp_primary;
      wire [               1:0] f_snp_primary_op;
      wire [               3:0] f_snp_count;
      wire                      f_vict;
      wire                      f_vict_dirty;
      wire                      f_need_wb;
      wire                      f_need_snpq;
      wire                      f_mem_read;
      wire                      f_repl_valid;
      wire [               1:0] f_repl_op;

      hyl_filter_actions u_actions (
          .d_kind             (d_kind),
          .d_op               (d_op),
          .d_agent            (d_agent),
          .d_head             (d_head),
          .d_hit              (d_hit),
          .d_hit_locked       (d_hit_locked),
          .d_valid_bit        (d_valid_bit),
          .d_dirty_bit        (d_dirty_bit),
          .d_cv               (d_cv),
          .d_excl             (d_excl),
          .d_fwd              (d_fwd),
          .d_set_wait         (d_set_wait),
          .d_victim_found     (d_victim_found),
          .d_vict_valid       (d_vict_valid),
          .d_vict_dirty       (d_vict_dirty),
          .d_snp_data         (d_snp_data),
          .d_snp_dirty        (d_snp_dirty),
          .d_snp_kept         (d_snp_kept),
          .d_comp_mode        (d_comp_mode),
          .d_fill_err         (d_fill_err),
          .d_sf_hit           (d_sf_hit),
          .d_sf_hit_locked    (d_sf_hit_locked),
          .d_sf_free          (d_sf_free),
          .d_sf_victim        (d_sf_victim),
          .d_sf_vict_excl     (d_sf_vict_excl),
          .d_sf_vict_in_llc   (d_sf_vict_in_llc),
          .d_sf_vict_busy     (d_sf_vict_busy),
          .d_sf_vict_at_fill  (d_sf_vict_at_fill),
          .d_sf_own_in_llc    (d_sf_own_in_llc),
          .d_sf_state         (d_sf_state),
          .d_busy             (d_busy),
          .d_holds            (d_holds),
          .d_vw_read          (d_vw_read),
          .d_vw_mine          (d_vw_mine),
          .d_vw_free          (d_vw_free),
          .d_front_filter     (d_front_filter),
          .a_act              (f_act),
          .a_reason           (f_reason),
          .a_retry_ok         (f_retry_ok),
          .a_grant            (f_grant),
          .a_llc_read         (f_llc_read),
          .a_llc_write        (f_llc_write),
          .a_deliver          (f_deliver),
          .a_comp             (f_comp),
          .a_commit           (f_commit),
          .a_lock             (f_lock),
          .a_tag_write        (f_tag_write),
          .a_tag_new          (f_tag_new),
          .a_tag_valid        (f_tag_valid),
          .a_tag_dirty        (f_tag_dirty),
          .a_cv               (a_cv),
          .a_excl             (a_excl),
          .a_fwd              (a_fwd),
          .a_snoop            (f_snoop),
          .a_snp_targets      (f_snp_targets),
          .a_snp_primary_valid(f_snp_primary_valid),
          .a_snp_primary      (f_snp_primary),
          .a_snp_primary_op   (f_snp_primary_op),
          .a_snp_count        (f_snp_count),
          .a_vict             (f_vict),
          .a_vict_dirty       (f_vict_dirty),
          .a_need_wb          (f_need_wb),
          .a_need_snpq        (f_need_snpq),
          .a_mem_read         (f_mem_read),
          .a_repl_valid       (f_repl_valid),
          .a_repl_op          (f_repl_op),
          .a_sf_write         (a_sf_write),
          .a_sf_clear         (a_sf_clear),
          .a_sf_touch         (a_sf_touch),
          .a_sf_reread        (a_sf_reread),
          .a_sf_way_sel       (a_sf_way_sel),
          .a_sf_state_write   (a_sf_state_write),
          .a_sf_state         (a_sf_state),
          .a_way_sel          (a_way_sel),
          .a_commit_cv        (a_commit_cv),
          .a_commit_excl      (a_commit_excl),
          .a_commit_dirty     (a_commit_dirty)
      );

      always @(*) begin
        a_act               = f_act;
        a_reason            = f_reason;
        a_retry_ok          = f_retry_ok;
        a_grant             = f_grant;
        a_llc_read          = f_llc_read;
        a_llc_write         = f_llc_write;
        a_deliver           = f_deliver;
        a_comp              = f_comp;
        a_commit            = f_commit;
        a_lock              = f_lock;
        a_tag_write         = f_tag_write;
        a_tag_new           = f_tag_new;
        a_tag_valid         = f_tag_valid;
        a_tag_dirty         = f_tag_dirty;
        a_snoop             = f_snoop;
        a_snp_targets       = f_snp_targets;
        a_snp_primary_valid = f_snp_primary_valid;
        a_snp_primary       = f_snp_primary;
        a_snp_primary_op    = f_snp_primary_op;
        a_snp_count         = f_snp_count;
        a_vict              = f_vict;
        a_vict_dirty        = f_vict_dirty;
        a_need_wb           = f_need_wb;
        a_need_snpq         = f_need_snpq;
        a_mem_read          = f_mem_read;
        a_repl_valid        = f_repl_valid;
        a_repl_op           = f_repl_op;
      end

      // Victim inputs that only the inclusive table reads
      wire unused_inclusive = &{1'b0, d_vict_empty, d_vict_excl};
    end
  endgenerate

  function [`HYL_NUM_CORES-1:0] req_bit_of;
    input [`HYL_CORE_W-1:0] id;
    begin
      req_bit_of = {{(`HYL_NUM_CORES - 1) {1'b0}}, 1'b1} << id;
    end
  endfunction

  // Snoop job queue
  reg [JOB_W-1:0] job_reg[0:QUEUE_DEPTH-1];
  reg [1:0] head_reg;
  reg [1:0] tail_reg;
  reg [2:0] used_reg;
  reg [2:0] used_next;
  reg [2:0] held_reg;
  reg [2:0] held_next;
  reg [`HYL_NUM_CORES-1:0] left_reg;
  reg [`HYL_NUM_CORES-1:0] left_next;

  wire [JOB_W-1:0] job0 = {
    job0_entry, job0_line, job0_primary_op, job0_primary, job0_primary_valid, job0_targets
  };
  wire [JOB_W-1:0] job1 = {
    job1_entry, job1_line, `HYL_SNP_INV, {`HYL_CORE_W{1'b0}}, 1'b0, job1_targets
  };

  wire [JOB_W-1:0] head_job = job_reg[head_reg];
  wire [`HYL_NUM_CORES-1:0] head_targets = head_job[`HYL_NUM_CORES-1:0];
  wire head_primary_valid = head_job[`HYL_NUM_CORES];
  wire [`HYL_CORE_W-1:0] head_primary = head_job[`HYL_NUM_CORES+1+:`HYL_CORE_W];
  wire [1:0] head_primary_op = head_job[`HYL_NUM_CORES+1+`HYL_CORE_W+:2];
  wire [`HYL_LINE_W-1:0] head_line = head_job[`HYL_NUM_CORES+3+`HYL_CORE_W+:`HYL_LINE_W];
  wire [`HYL_ENTRY_W-1:0] head_entry = head_job[JOB_W-1-:`HYL_ENTRY_W];

  // The first message of a job uses the stored targets, later ones the remainder
  wire queue_nonempty = used_reg != 3'd0;
  wire first_message = left_reg == {`HYL_NUM_CORES{1'b0}};
  wire [`HYL_NUM_CORES-1:0] pending = first_message ? head_targets : left_reg;

  reg [`HYL_CORE_W-1:0] dest;
  always @(*) begin
    dest = {`HYL_CORE_W{1'b0}};
    for (core = `HYL_NUM_CORES - 1; core >= 0; core = core - 1) begin
      if (pending[core]) begin
        dest = core[`HYL_CORE_W-1:0];
      end
    end
  end

  wire [`HYL_NUM_CORES-1:0] remaining = pending & ~req_bit_of(dest);
  wire [1:0] dest_op = (head_primary_valid && (head_primary == dest)) ? head_primary_op :
      `HYL_SNP_INV;
  wire send = queue_nonempty && m_snp_ready;
  wire pop = send && (remaining == {`HYL_NUM_CORES{1'b0}});

  assign m_snp_valid = queue_nonempty;
  assign m_snp_flit  = {dest, head_entry, SLICE_ID, head_line, dest_op};
  assign snoop_sent  = send;

  // Reservations are counted with the stored jobs, so a reserved job always finds room
  assign snpq_avail  = held_reg != QUEUE_FULL;

  always @(*) begin
    held_next = held_reg;
    if (snpq_take && !pop) begin
      held_next = held_reg + 1'b1;
    end else if (pop && !snpq_take) begin
      held_next = held_reg - 1'b1;
    end
    used_next = used_reg + {2'b00, job0_valid} + {2'b00, job1_valid} - {2'b00, pop};
    left_next = left_reg;
    if (send) begin
      left_next = remaining;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      head_reg <= 2'd0;
      tail_reg <= 2'd0;
      used_reg <= 3'd0;
      held_reg <= 3'd0;
      left_reg <= {`HYL_NUM_CORES{1'b0}};
    end else begin
      head_reg <= head_reg + {1'b0, pop};
      tail_reg <= tail_reg + {1'b0, job0_valid} + {1'b0, job1_valid};
      used_reg <= used_next;
      held_reg <= held_next;
      left_reg <= left_next;
    end
  end

  always @(posedge clk) begin
    if (job0_valid) begin
      job_reg[tail_reg] <= job0;
    end
    if (job1_valid) begin
      job_reg[tail_reg+{1'b0, job0_valid}] <= job1;
    end
  end

endmodule
