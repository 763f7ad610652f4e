// Layout run of one list of classes 1 to 3 (syn/kind.tcl)
module rvr_inport_list_c123 #(
    parameter integer RADIX = 64,
    parameter integer BUF_FLITS = 512
);

  rvr_inport_list #(
      .RADIX    (RADIX),
      .BUF_FLITS(BUF_FLITS),
      .ORDERED  (0)
  ) u_list ();

endmodule
