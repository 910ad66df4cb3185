// Shared widths, encodings and flit layouts
`ifndef HYL_DEFS_VH
`define HYL_DEFS_VH

// Geometry
`define HYL_NUM_CORES 8
`define HYL_CORE_W 3
`define HYL_NUM_AGENTS 9
`define HYL_AGENT_W 4
`define HYL_IO_AGENT 4'd8
`define HYL_NUM_SLICES 8
`define HYL_SLICE_W 3
`define HYL_NUM_MEM_PORTS 2
`define HYL_SLICES_PER_PORT 4

// The gate-level testbench's synthesis keeps the slice's commit hooks
`ifdef HYL_GATE_HOOKS
`define HYL_GATE_KEEP (* keep *)
`else
`define HYL_GATE_KEEP
`endif

`define HYL_PA_W 48
`define HYL_LINE_W 42
`define HYL_SET_W 10
`define HYL_BANK_W 2
`define HYL_NUM_BANKS 4
`define HYL_TAG_W 29
`define HYL_WAYS 16
`define HYL_WAY_W 4
`define HYL_FILTER_WAYS 12
`define HYL_ENTRIES 32
`define HYL_ENTRY_W 5
`define HYL_TXID_W 6
`define HYL_COS_W 2
`define HYL_NUM_COS 4
`define HYL_RRPV_W 2

// Tag bits at a set count: the line above the set index, less PA[18:16],
// which the slice number rebuilds
`define HYL_TAG_BITS(set_w) (`HYL_LINE_W - (set_w) - `HYL_SLICE_W)

// A scan pass carries its way and array above the set in its line field
`define HYL_SCAN_WAY_LSB(set_w) (set_w)
`define HYL_SCAN_FILTER_BIT(set_w) ((set_w) + `HYL_WAY_W)

// Data
`define HYL_BEAT_W 256
`define HYL_LINE_BEATS 2
`define HYL_LINE_BITS 512
`define HYL_LINE_BYTES 64

// Data buffer slots: tracker entries, incoming writebacks (one per core),
// outgoing writebacks (the writeback buffer)
`define HYL_SLOTS 48
`define HYL_SLOT_W 6
`define HYL_SLOT_WB_IN 6'd32
`define HYL_SLOT_WB_OUT 6'd40
`define HYL_WB_ENTRIES 8
`define HYL_WB_W 3
`define HYL_PEND_WRITES 24
`define HYL_MAX_MEM_READS 28

// Memory and I/O AXI
`define HYL_MEM_ID_W 7
`define HYL_MEM_DATA_W 512
`define HYL_IO_ID_W 8
`define HYL_IO_DATA_W 256
`define HYL_APB_ADDR_W 12

// Request opcodes (core to LLC, request channel)
`define HYL_REQ_OP_W 3
`define HYL_REQ_READ_SHARED 3'd0
`define HYL_REQ_READ_UNIQUE 3'd1
`define HYL_REQ_UPGRADE 3'd2
`define HYL_REQ_IO_READ 3'd4
`define HYL_REQ_IO_WRITE_PART 3'd5
`define HYL_REQ_IO_WRITE_FULL 3'd6

// Upstream response opcodes (core to LLC, response channel)
`define HYL_URSP_OP_W 2
`define HYL_URSP_WRITE_BACK 2'd0
`define HYL_URSP_EVICT_CLEAN 2'd1
`define HYL_URSP_IO_COMMIT 2'd2
`define HYL_URSP_IO_CANCEL 2'd3

// Snoop response kinds and final states (core to LLC, snoop-response channel)
`define HYL_SRSP_SNP_RESP 1'b0
`define HYL_SRSP_COMP_ACK 1'b1
`define HYL_FINAL_I 2'd0
`define HYL_FINAL_S 2'd1
`define HYL_FINAL_KEEP 2'd2

// Upstream data kinds (core to LLC, data channel)
`define HYL_UDAT_WRITE_BACK 2'd0
`define HYL_UDAT_SNOOP 2'd1
`define HYL_UDAT_IO_WRITE 2'd2

// Snoop opcodes (LLC to core)
`define HYL_SNP_SHARED 2'd0
`define HYL_SNP_UNIQUE 2'd1
`define HYL_SNP_INV 2'd2
`define HYL_SNP_ONCE 2'd3

// Downstream response opcodes (LLC to core)
`define HYL_DRSP_COMP 2'd0
`define HYL_DRSP_WB_ACK 2'd1
`define HYL_DRSP_IO_READY 2'd2
`define HYL_DRSP_IO_DONE 2'd3

// Granted state on read data (LLC to core)
`define HYL_GRANT_F 2'd0
`define HYL_GRANT_E 2'd1
`define HYL_GRANT_M 2'd2
`define HYL_GRANT_NONE 2'd3

// Transaction opcodes inside a slice and on the commit event
`define HYL_TXN_W 4
`define HYL_TXN_READ_SHARED 4'd0
`define HYL_TXN_READ_UNIQUE 4'd1
`define HYL_TXN_UPGRADE 4'd2
`define HYL_TXN_IO_READ 4'd4
`define HYL_TXN_IO_WRITE_PART 4'd5
`define HYL_TXN_IO_WRITE_FULL 4'd6
`define HYL_TXN_WRITE_BACK 4'd8
`define HYL_TXN_EVICT_CLEAN 4'd9
`define HYL_TXN_MAINT_CLEAN 4'd12
`define HYL_TXN_MAINT_FLUSH 4'd13
`define HYL_MAINT_AGENT 4'd9
`define HYL_REQ_MAINT_CLEAN 3'd3
`define HYL_REQ_MAINT_FLUSH 3'd7

// Request flit: {cos, txid, line, opcode}
`define HYL_REQ_W 53
`define HYL_REQ_OP 2:0
`define HYL_REQ_LINE 44:3
`define HYL_REQ_TXID 50:45
`define HYL_REQ_COS 52:51

// Upstream response flit: {entry, slice, line, opcode}
`define HYL_URSP_W 52
`define HYL_URSP_OP 1:0
`define HYL_URSP_LINE 43:2
`define HYL_URSP_SLICE 46:44
`define HYL_URSP_ENTRY 51:47

// Snoop response flit: {dirty, data, final, entry, slice, kind}
`define HYL_SRSP_W 13
`define HYL_SRSP_KIND 0
`define HYL_SRSP_SLICE 3:1
`define HYL_SRSP_ENTRY 8:4
`define HYL_SRSP_FINAL 10:9
`define HYL_SRSP_DATA 11
`define HYL_SRSP_DIRTY 12

// Upstream data flit: {data, beat, entry, slice, kind}
`define HYL_UDAT_W 267
`define HYL_UDAT_KIND 1:0
`define HYL_UDAT_SLICE 4:2
`define HYL_UDAT_ENTRY 9:5
`define HYL_UDAT_BEAT 10
`define HYL_UDAT_DATA 266:11

// Snoop flit: {entry, slice, line, opcode}
`define HYL_SNP_W 52
`define HYL_SNP_OP 1:0
`define HYL_SNP_LINE 43:2
`define HYL_SNP_SLICE 46:44
`define HYL_SNP_ENTRY 51:47

// Downstream response flit: {err, entry, slice, txid, opcode}
`define HYL_DRSP_W 17
`define HYL_DRSP_OP 1:0
`define HYL_DRSP_TXID 7:2
`define HYL_DRSP_SLICE 10:8
`define HYL_DRSP_ENTRY 15:11
`define HYL_DRSP_ERR 16

// Downstream data flit: {data, beat, err, grant, entry, slice, txid}
`define HYL_DDAT_W 274
`define HYL_DDAT_TXID 5:0
`define HYL_DDAT_SLICE 8:6
`define HYL_DDAT_ENTRY 13:9
`define HYL_DDAT_GRANT 15:14
`define HYL_DDAT_ERR 16
`define HYL_DDAT_BEAT 17
`define HYL_DDAT_DATA 273:18

// Slice select: bit i is the XOR of PA[6+3k+i] for k = 0..13
`define HYL_SLICE_OF(line) { ^((line) & 42'h92_4924_9249 << 2), ^((line) & 42'h92_4924_9249 << 1), ^((line) & 42'h92_4924_9249) }

// Class-of-service mask vector: class c owns bits [16c+15:16c]
`define HYL_COS_MASKS_W 64

// Replacement insertion modes
`define HYL_REPL_SRRIP 2'd0
`define HYL_REPL_BRRIP 2'd1
`define HYL_REPL_DRRIP 2'd2

// Per-slice event vector bits
`define HYL_EVT_W 8
`define HYL_EVT_READ_HIT 0
`define HYL_EVT_READ_MISS 1
`define HYL_EVT_SNOOP 2
`define HYL_EVT_WRITE_BACK 3
`define HYL_EVT_MEM_READ 4
`define HYL_EVT_MEM_WRITE 5
`define HYL_EVT_ECC_CORRECTED 6
`define HYL_EVT_PARK 7

// Slice-internal codes: pass kinds, data-array use, decide actions, wait reasons
`define HYL_SLICE_CODES
`define HYL_ID_W 6
`define HYL_PASS_W 3
`define HYL_PASS_REQ 3'd0
`define HYL_PASS_EVICT 3'd1
`define HYL_PASS_SNPDONE 3'd2
`define HYL_PASS_FILL 3'd3
`define HYL_PASS_VICT 3'd4
`define HYL_PASS_FIX 3'd5
`define HYL_PASS_SCAN 3'd6
`define HYL_DUSE_W 2
`define HYL_DUSE_NONE 2'd0
`define HYL_DUSE_READ 2'd1
`define HYL_DUSE_WRITE 2'd2
`define HYL_ACT_W 3
`define HYL_ACT_NOP 3'd0
`define HYL_ACT_PARK 3'd1
`define HYL_ACT_GRANT 3'd2
`define HYL_ACT_SNOOP 3'd3
`define HYL_ACT_MISS 3'd4
`define HYL_ACT_DONE 3'd5
`define HYL_WAIT_W 2
`define HYL_WAIT_SET 2'd0
`define HYL_WAIT_WB 2'd1
`define HYL_WAIT_SNPQ 2'd2
`define HYL_POS_W 6

// Presence update of a transaction (hyl_presence)
`define HYL_PMODE_W 3
`define HYL_PMODE_KEEP 3'd0
`define HYL_PMODE_EXCL 3'd1
`define HYL_PMODE_SHARE 3'd2
`define HYL_PMODE_OWNER_SHARE 3'd3
`define HYL_PMODE_REMOVE 3'd4
`define HYL_PMODE_CLEAR 3'd5

// Replacement state update of a pass
`define HYL_REPL_OP_HIT 2'd0
`define HYL_REPL_OP_VICTIM 2'd1
`define HYL_REPL_OP_FILL 2'd2

// Non-inclusive build: an entry's filter state, the filter way and the LLC
// way that the write stage takes
`define HYL_SF_NONE 2'd0
`define HYL_SF_OWN 2'd1
`define HYL_SF_REDO 2'd2
`define HYL_SF_EVICT 2'd3
`define HYL_SFW_OWN 2'd0
`define HYL_SFW_HIT 2'd1
`define HYL_SFW_VICTIM 2'd2
`define HYL_WAYSEL_PASS 2'd0
`define HYL_WAYSEL_VICTIM 2'd1
`define HYL_WAYSEL_HELD 2'd2

`endif
