// Layout run of one ordered list of class 0 (syn/kind.tcl)
module rvr_inport_list_c0 #(
    parameter integer RADIX = 64,
    parameter integer BUF_FLITS = 512
);

  rvr_inport_list #(
      .RADIX    (RADIX),
      .BUF_FLITS(BUF_FLITS),
      .ORDERED  (1)
  ) u_list ();

endmodule
