# Adds to every cell model with an asynchronous set or reset pin a check, for the
# reset testbench in Icarus, that the pin is never X at a clock edge. The Liberty
# models treat an X on those pins as inactive and load D, which would hide it. The
# count goes to the testbench named by -v top (rvr_gates_reset_tb by default).

BEGIN {
  if (top == "") top = "rvr_gates_reset_tb"
}

/^module/ {
  pins = ""
}

/^  input (RESETN|SETN);$/ {
  pin = $2
  sub(/;/, "", pin)
  pins = pins (pins == "" ? "" : ", ") pin
}

/^endmodule/ && pins != "" {
  print "`ifdef RVR_GATES_RESET_PINS"
  print "  always @(posedge CLK)"
  print "    if (^{" pins "} === 1'bx) begin"
  print "      if (" top ".reset_pin_errors < 8)"
  print "        $display(\"ERROR: X on a reset pin of %m\");"
  print "      " top ".reset_pin_errors = " top ".reset_pin_errors + 1;"
  print "    end"
  print "`endif"
  checked++
}

{
  print
}

END {
  if (checked == 0) {
    print "reset_pins.awk: no cell with a RESETN or SETN pin" > "/dev/stderr"
    exit 1
  }
}
