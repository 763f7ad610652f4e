# Splits the router netlist into its units for the reset check run unit by unit.
# Run as: awk -v top=<module> -v out=<dir> -f split_units.awk <netlist> <netlist>
# The units are the netlist's own modules that the top module instantiates. The
# first pass reads the module names, ports and instances, and the second writes:
#   out/top.v             the top module, each unit instance on a stub of its own
#   out/stubs.v           the stubs, which record the unit's inputs and replay its outputs
#   out/vtop.v            the top module for Verilator, unit j instantiated as rvr_gates_unit_<j>
#   out/vunit<j>.v        unit j as rvr_gates_unit_<j>, with its sub-blocks, for Verilator
#   out/mod/m<k>.v        every other module, one file each
#   out/unit<j>.f         the module files of distinct unit j and of its sub-blocks
#   out/unit<j>.v         the harness of unit j, which replays its inputs and records its outputs
#   out/unit<j>.in_pins   the input bits of unit j, in trace order (out_pins likewise)
#   out/units.txt         one line per unit instance: index, distinct unit, module, instance

function module_name(line, name) {
  split(line, field, /[ \t]+/)
  name = field[2]
  if (substr(name, 1, 1) != "\\") sub(/\(.*/, "", name)
  return name
}

function port_width(range, bounds) {
  if (range == "") return 1
  gsub(/[\[\]]/, "", range)
  split(range, bounds, ":")
  return bounds[1] > bounds[2] ? bounds[1] - bounds[2] + 1 : bounds[2] - bounds[1] + 1
}

function port_bits(range, bounds) {
  if (range == "") return "-"
  gsub(/[\[\]]/, "", range)
  split(range, bounds, ":")
  return bounds[1] ":" bounds[2]
}

# pin names of one direction of a module, MSB first as the trace prints them
function write_pins(mod, dir, file, p, name, bounds, bit, step) {
  printf "" > file
  for (p = 1; p <= ports[mod]; p++) {
    if (port_dir[mod, p] != dir || port_name[mod, p] == "clk") continue
    name = port_name[mod, p]
    if (port_range[mod, p] == "") {
      print name > file
      continue
    }
    split(port_bits(port_range[mod, p]), bounds, ":")
    step = bounds[1] >= bounds[2] ? -1 : 1
    for (bit = bounds[1]; bit != bounds[2] + step; bit += step) print name "[" bit "]" > file
  }
  close(file)
}

# port list of a module, with the pins of one direction joined MSB first
function joined(mod, dir, p, list) {
  list = ""
  for (p = 1; p <= ports[mod]; p++)
    if (port_dir[mod, p] == dir && port_name[mod, p] != "clk")
      list = list (list == "" ? "" : ", ") port_name[mod, p] " "
  return list
}

function width(mod, dir, p, total) {
  total = 0
  for (p = 1; p <= ports[mod]; p++)
    if (port_dir[mod, p] == dir && port_name[mod, p] != "clk") total += port_width(port_range[mod, p])
  return total
}

function declarations(mod, file, p) {
  for (p = 1; p <= ports[mod]; p++)
    print "  " port_dir[mod, p] " " (port_range[mod, p] == "" ? "" : port_range[mod, p] " ") \
      port_name[mod, p] " ;" > file
}

function header(name, mod, file, p, list) {
  list = ""
  for (p = 1; p <= ports[mod]; p++) list = list (list == "" ? "" : ", ") port_name[mod, p] " "
  print "module " name " (" list ");" > file
}

function trace(mod, file, unit, record, replay, record_kind, replay_kind) {
  print "  rvr_gates_trace #(" > file
  print "      .RECORD_BITS(" width(mod, record) ")," > file
  print "      .REPLAY_BITS(" width(mod, replay) ")," > file
  if (unit != "") print "      .UNIT(" unit ")," > file
  print "      .RECORD_KIND(\"" record_kind "\")," > file
  print "      .REPLAY_KIND(\"" replay_kind "\")" > file
  print "  ) u_trace (" > file
  print "      .clk(clk)," > file
}

function collect(mod, list, p, child) {
  if (mod in seen) return
  seen[mod] = 1
  list_files = list_files out "/mod/m" index_of[mod] ".v\n"
  for (p = 1; p <= children[mod]; p++) {
    child = child_type[mod, p]
    if (child in index_of) collect(child)
  }
}

# first pass: modules, ports and instances
FNR == NR {
  if (/^module /) {
    current = module_name($0)
    modules++
    index_of[current] = modules
    name_of[modules] = current
    ports[current] = 0
    children[current] = 0
    next
  }
  if (/^  (input|output|inout) /) {
    line = $0
    sub(/;[ \t]*$/, "", line)
    sub(/^  /, "", line)
    n = split(line, field, /[ \t]+/)
    range = n >= 3 && substr(field[2], 1, 1) == "[" ? field[2] : ""
    ports[current]++
    port_dir[current, ports[current]] = field[1]
    port_range[current, ports[current]] = range
    port_name[current, ports[current]] = field[n]
    if (field[1] == "inout") inouts++
    next
  }
  if (/^  [^ (]/ && NF == 3 && $3 == "(" && $1 !~ /^(assign|always|initial|wire|reg)$/) {
    children[current]++
    child_type[current, children[current]] = $1
    if (current == top) {
      instances++
      instance_type[instances] = $1
      instance_name[instances] = $2
    }
  }
  next
}

# second pass: the split files
FNR == 1 {
  if (!(top in index_of)) {
    print "split_units.awk: no module " top > "/dev/stderr"
    exit 1
  }
  if (inouts > 0) {
    print "split_units.awk: the netlist has inout ports" > "/dev/stderr"
    exit 1
  }
  system("mkdir -p " out "/mod")
  printf "" > (out "/units.txt")
  for (i = 1; i <= instances; i++) {
    type = instance_type[i]
    if (!(type in index_of)) continue
    if (!(type in unit_of)) {
      distinct++
      unit_of[type] = distinct
      unit_module[distinct] = type
    }
    units++
    stub_of[i] = units
    print units, unit_of[type], type, instance_name[i] > (out "/units.txt")
  }
  if (units == 0) {
    print "split_units.awk: " top " instantiates no module of the netlist" > "/dev/stderr"
    exit 1
  }
  current = ""
  top_instance = 0
}

/^module / {
  current = module_name($0)
  file = current == top ? out "/top.v" : out "/mod/m" index_of[current] ".v"
  print > file
  if (current == top) print > (out "/vtop.v")
  next
}

{
  if (current == "") next
  if (current == top) {
    line = $0
    if (/^  [^ (]/ && NF == 3 && $3 == "(" && $1 !~ /^(assign|always|initial|wire|reg)$/) {
      top_instance++
      if (top_instance in stub_of) {
        sub(/^  [^ ]+/, "  rvr_gates_unit_" unit_of[instance_type[top_instance]], line)
        sub(/^  [^ ]+/, "  rvr_gates_stub_" stub_of[top_instance])
      }
    }
    print line > (out "/vtop.v")
  }
  print > file
  if (/^endmodule/) {
    close(file)
    current = ""
  }
}

END {
  if (units == 0) exit 1

  # stubs for the top-level run
  stubs = out "/stubs.v"
  print "// Generated by dv/gates/split_units.awk from the netlist" > stubs
  for (i = 1; i <= instances; i++) {
    if (!(i in stub_of)) continue
    type = instance_type[i]
    print "" > stubs
    header("rvr_gates_stub_" stub_of[i], type, stubs)
    declarations(type, stubs)
    trace(type, stubs, stub_of[i], "input", "output", "in", "out")
    print "      .record({" joined(type, "input") "})," > stubs
    print "      .replay({" joined(type, "output") "})" > stubs
    print "  );" > stubs
    print "endmodule" > stubs
  }
  close(stubs)

  # harness and file list of every distinct unit
  for (j = 1; j <= distinct; j++) {
    type = unit_module[j]
    clock = 0
    for (p = 1; p <= ports[type]; p++) if (port_name[type, p] == "clk" && port_dir[type, p] == "input") clock = 1
    if (!clock) {
      print "split_units.awk: unit " type " has no clk input" > "/dev/stderr"
      exit 1
    }
    harness = out "/unit" j ".v"
    print "// Generated by dv/gates/split_units.awk from the netlist: " type > harness
    print "module rvr_gates_unit (" > harness
    print "    clk" > harness
    print ");" > harness
    print "  input wire clk;" > harness
    print "  wire [" width(type, "input") - 1 ":0] in_bits;" > harness
    print "  wire [" width(type, "output") - 1 ":0] out_bits;" > harness
    print "" > harness
    trace(type, harness, "", "output", "input", "out", "in")
    print "      .record(out_bits)," > harness
    print "      .replay(in_bits)" > harness
    print "  );" > harness
    print "" > harness
    print "  " type " u_unit (" > harness
    print "      .clk(clk)," > harness
    for (dir_index = 1; dir_index <= 2; dir_index++) {
      dir = dir_index == 1 ? "input" : "output"
      bus = dir_index == 1 ? "in_bits" : "out_bits"
      bit = width(type, dir) - 1
      for (p = 1; p <= ports[type]; p++) {
        if (port_dir[type, p] != dir || port_name[type, p] == "clk") continue
        w = port_width(port_range[type, p])
        connections[++connection_count] = "      ." port_name[type, p] " (" bus "[" bit ":" bit - w + 1 "])"
        bit -= w
      }
    }
    for (c = 1; c <= connection_count; c++)
      print connections[c] (c < connection_count ? "," : "") > harness
    connection_count = 0
    print "  );" > harness
    print "endmodule" > harness
    close(harness)

    write_pins(type, "input", out "/unit" j ".in_pins")
    write_pins(type, "output", out "/unit" j ".out_pins")

    delete seen
    list_files = ""
    collect(type)
    printf "%s", list_files > (out "/unit" j ".f")
    close(out "/unit" j ".f")

    # Verilator 5.052 stopped on a block whose name holds the escapes of a Yosys
    # parameter name, so the unit goes to Verilator as rvr_gates_unit_<j>.
    verilator_file = out "/vunit" j ".v"
    count = split(list_files, member, "\n")
    for (m = 1; m <= count; m++) {
      if (member[m] == "") continue
      first = 1
      while ((getline line < member[m]) > 0) {
        if (first && m == 1) sub(/^module [^ (]+/, "module rvr_gates_unit_" j " ", line)
        first = 0
        print line > verilator_file
      }
      close(member[m])
    }
    close(verilator_file)
  }
  print "split_units.awk: " units " unit instances of " distinct " distinct units, " modules " modules"
}
