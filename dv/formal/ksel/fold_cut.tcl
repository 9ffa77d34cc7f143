# ==============================================================================
# fold_cut.tcl : cut the merge tree root and narrow its keys
# ==============================================================================

# Arguments: list length (K_MAX), key width, narrow key width, source width
set length   [lindex $argv 0]
set key_w    [lindex $argv 1]
set narrow_w [lindex $argv 2]
set src_w    [lindex $argv 3]

# Root registers become free values, so the merge tree drops out
yosys cutpoint {w:u_dut.g_level?2?.g_node?0?.key_q} {w:u_dut.g_level?2?.g_node?0?.src_q}
yosys opt_clean -purge
yosys cd fold_formal
yosys rename {u_dut.g_level[2].g_node[0].key_q} fold_root_key
yosys rename {u_dut.g_level[2].g_node[0].src_q} fold_root_src

# Upper key bits tied low
set upper_w [expr {$key_w - $narrow_w}]
set zeros   "${upper_w}'b[string repeat 0 $upper_w]"
for {set rank 0} {$rank < $length} {incr rank} {
  set low  [expr {$rank * $key_w + $narrow_w}]
  set high [expr {$rank * $key_w + $key_w - 1}]
  yosys connect -set "fold_root_key\[$high:$low\]" $zeros
}

# Each root entry carries its own rank as its source
for {set rank 0} {$rank < $length} {incr rank} {
  set low  [expr {$rank * $src_w}]
  set high [expr {$low + $src_w - 1}]
  set bits ""
  for {set bit [expr {$src_w - 1}]} {$bit >= 0} {incr bit -1} {
    append bits [expr {($rank >> $bit) & 1}]
  }
  yosys connect -set "fold_root_src\[$high:$low\]" "${src_w}'b$bits"
}
yosys cd ..
yosys opt_clean
