// The alignment bench on the non-inclusive build
module tb_tracker_align_noninc;

  tb_tracker_align #(.INCLUSIVE(0)) bench ();

endmodule
