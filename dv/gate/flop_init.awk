# Copy of the cell primitives in which every flop starts at value v, and in which a flop
# ignores its clock while that is unknown, so that the start value survives time 0
/^primitive/ {
  flop = $2 ~ /^ihp_dff/ && $2 !~ /_err$/
  line = $0
  sub(/^[^(]*\(/, "", line)
  sub(/\).*/, "", line)
  inputs = split(line, names, ",") - 1
}
flop && /^[ \t]*table/ {
  print "\tinitial q = 1'b" v ";"
  print
  rest = ""
  for (i = 3; i <= inputs; i++) rest = rest " ?"
  print "\t\t? (x0)" rest " : ? : -;"
  rest = ""
  for (i = 4; i <= inputs; i++) rest = rest " ?"
  print "\t\t? x *" rest " : ? : -;"
  next
}
{ print }
