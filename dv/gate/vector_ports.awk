# Wraps module <top> of a netlist whose ports are split into bits in <top>_ports with vector ports.
# Usage: awk -v top=al_top -f vector_ports.awk netlist.v > ports.v

$1 == "module" {
  name = $2
  sub(/\(.*/, "", name)
  inside = name == top
  next
}

inside && $1 == "endmodule" {
  inside = 0
}

inside && ($1 == "input" || $1 == "output") {
  declared = $2
  if (declared ~ /^\[/) {
    width = declared
    declared = $3
  } else {
    width = ""
  }
  sub(/;$/, "", declared)
  sub(/^\\/, "", declared)
  base = declared
  bit = -1
  if (declared ~ /\[[0-9]+\]$/) {
    sub(/\[[0-9]+\]$/, "", base)
    bit = substr(declared, length(base) + 2)
    sub(/\]$/, "", bit)
    bit += 0
  }
  if (!(base in direction)) {
    order[ports++] = base
    direction[base] = $1
    msb[base] = -1
    range[base] = width
  }
  if (bit > msb[base]) msb[base] = bit
  if (bit >= 0) split_port[base] = 1
}

END {
  if (ports == 0) {
    print "vector_ports: no module " top > "/dev/stderr"
    exit 1
  }
  printf "module %s_ports (\n", top
  for (i = 0; i < ports; i++) printf "    %s%s\n", order[i], i < ports - 1 ? "," : ""
  print ");"
  for (i = 0; i < ports; i++) {
    p = order[i]
    if (split_port[p]) printf "  %s [%d:0] %s;\n", direction[p], msb[p], p
    else if (range[p] != "") printf "  %s %s %s;\n", direction[p], range[p], p
    else printf "  %s %s;\n", direction[p], p
  }
  printf "  %s u_netlist (\n", top
  n = 0
  for (i = 0; i < ports; i++) {
    p = order[i]
    if (split_port[p]) {
      for (b = 0; b <= msb[p]; b++) {
        connections[n++] = sprintf("      .\\%s[%d] (%s[%d])", p, b, p, b)
      }
    } else {
      connections[n++] = sprintf("      .%s(%s)", p, p)
    }
  }
  for (i = 0; i < n; i++) printf "%s%s\n", connections[i], i < n - 1 ? "," : ""
  print "  );"
  print "endmodule"
}
