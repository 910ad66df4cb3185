// DPI imports of the C reference model
package hyl_ref_dpi;

  // Set-up
  import "DPI-C" function void hyl_ref_init(
    input int inclusive,
    input int seed,
    input int watchdog_cycles
  );

  // Slice hooks
  import "DPI-C" function int hyl_ref_commit(
    input int slice,
    input int entry,
    input longint line,
    input int txn,
    input int agent,
    input int grant,
    input int presence,
    input int excl,
    input int llc_dirty,
    input longint cycle
  );

  import "DPI-C" function int hyl_ref_alloc(
    input int slice,
    input int entry,
    input longint cycle
  );

  import "DPI-C" function int hyl_ref_retire(
    input int slice,
    input int entry,
    input longint cycle
  );

  import "DPI-C" function int hyl_ref_tick(input longint cycle);

  // Core-port events
  import "DPI-C" function int hyl_ref_request(
    input int core,
    input longint line,
    input int opcode,
    input int txid,
    input longint cycle
  );

  import "DPI-C" function int hyl_ref_evict(
    input int core,
    input longint line,
    input int urspop,
    input longint cycle
  );

  import "DPI-C" function int hyl_ref_snoop(
    input int core,
    input int slice,
    input int entry,
    input longint line,
    input int snpop,
    input longint cycle
  );

  import "DPI-C" function int hyl_ref_snoop_resp(
    input int core,
    input int slice,
    input int entry,
    input int final_state,
    input int data,
    input int dirty,
    input longint cycle
  );

  import "DPI-C" function int hyl_ref_grant(
    input int core,
    input longint line,
    input int txid,
    input int grant,
    input int err,
    input longint cycle
  );

  import "DPI-C" function int hyl_ref_l2_state(
    input int core,
    input longint line,
    input int mesif,
    input longint cycle
  );

  // Golden memory
  import "DPI-C" function void hyl_ref_store(
    input int core,
    input longint line,
    input bit [511:0] data,
    input longint cycle
  );

  import "DPI-C" function int hyl_ref_load_check(
    input int core,
    input longint line,
    input bit [511:0] data,
    input longint cycle
  );

  // I/O port
  import "DPI-C" function void hyl_ref_io_watch();

  import "DPI-C" function int hyl_ref_io_write(
    input longint line,
    input bit [511:0] data,
    input longint strobe,
    input longint tag,
    input longint cycle
  );

  import "DPI-C" function int hyl_ref_io_write_done(
    input longint tag,
    input longint cycle
  );

  import "DPI-C" function int hyl_ref_io_read_check(
    input longint line,
    input bit [511:0] data,
    input longint lanes,
    input longint cycle
  );

  // End of test
  import "DPI-C" function int hyl_ref_final();

  // Maintenance: memory contents of a line against its golden value
  import "DPI-C" function int hyl_ref_memory_check(
    input longint line,
    input bit [511:0] data,
    input longint cycle
  );

  // Maintenance: the operation from its accepted start to DONE
  import "DPI-C" function void hyl_ref_maint_start(
    input int flush,
    input int range,
    input longint first_line,
    input longint last_line,
    input int first_set,
    input int last_set,
    input int set_w,
    input longint cycle
  );

  import "DPI-C" function int hyl_ref_maint_by_address(
    input longint first_line,
    input longint last_line,
    input int set_w
  );

  import "DPI-C" function int hyl_ref_maint_done(input longint cycle);

endpackage
