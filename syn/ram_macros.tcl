# Replace every ram wrapper above 4096 bits by a macro of its own shape. The views are written by
# macros.py into view_dir, and the module to view pairs are returned. With collect set, the memories
# are gathered on a saved copy, so the design itself is left unelaborated.
set ::ram_macros_dir [file dirname [file normalize [info script]]]

proc map_ram_macros {view_dir arrays_file collect read_views} {
  file mkdir $view_dir
  if {$collect} {
    yosys design -save dfh_rtl
    yosys proc
    yosys memory_collect
  }
  yosys write_json $view_dir/memories.json
  if {$collect} {
    yosys design -load dfh_rtl
  }
  set pairs [exec python3 $::ram_macros_dir/macros.py $view_dir/memories.json $view_dir $arrays_file]
  file delete $view_dir/memories.json

  set views {}
  foreach {module view} $pairs {
    if {$read_views && [lsearch -exact $views $view] < 0} {
      yosys read_liberty -lib $view_dir/$view.lib
    }
    lappend views $view
    yosys chtype -map $module $view
  }
  return $pairs
}
