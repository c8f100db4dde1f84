# Copy of a PDK SRAM core model whose output registers (dr_*) start at value v,
# as flop_init.awk does for the cells, so that a macro not yet read drives no unknown
{ print }
$1 == "reg" && $NF ~ /^dr_[a-z_]*;$/ {
  name = $NF
  sub(/;$/, "", name)
  print "initial " name " = {$bits(" name "){1'b" v "}};"
}
