# cells of a flat netlist's top module, counting each unit instance with its own cells
/^module / {
  module = $2
  sub(/\(.*/, "", module)
  if (top == "") top = module
}
/^  [A-Za-z0-9_]+_ASAP7_75t_[RLS] / {
  cells[module]++
}
/^  dfh_[a-z0-9_]+ / {
  children[module] = children[module] " " $1
}
function total(name,    count, list, item) {
  count = cells[name]
  split(children[name], list, " ")
  for (item in list) count += total(list[item])
  return count
}
END {
  print total(top)
}
