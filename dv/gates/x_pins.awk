# Pins of one unit instance that are X in any checked cycle of its final trace.
# Run as: awk -v unit=<name> -v first=<sample> -v last=<sample> -f x_pins.awk <pins> <trace>

FNR == NR {
  pin[NR] = $0
  pins = NR
  next
}

FNR - 1 >= first && FNR - 1 <= last {
  if (length($0) != pins) {
    print "x_pins.awk: " unit " trace line " FNR " has " length($0) " bits for " pins " pins" > "/dev/stderr"
    bad = 1
    exit 1
  }
  for (b = 1; b <= pins; b++) if (substr($0, b, 1) ~ /[xXzZ]/) unknown[b] = 1
}

END {
  if (bad) exit 1
  for (b = 1; b <= pins; b++) {
    port = pin[b]
    sub(/\[[0-9]+\]$/, "", port)
    if (!(port in total)) order[++ports] = port
    total[port]++
    if (b in unknown) count[port]++
  }
  for (p = 1; p <= ports; p++)
    if (count[order[p]] > 0) print unit, order[p], count[order[p]] " of " total[order[p]] " bits X"
}
