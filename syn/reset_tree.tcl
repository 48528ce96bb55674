# Before placement repair_design inserts no buffer, so a reset net keeps
# every load on one driver. Each net of the reset trees below the given
# synchronizer stages, through the buffers and inverters that mapping put on
# them, is split into a balanced tree of buffers with at most reset_fanout
# loads each. Loads are taken in name order, so a leaf buffer serves one
# unit as it would after placement. Returns the number of buffers inserted.
proc buffer_reset_trees {stage_cells reset_fanout buffer_master} {
  set block [ord::get_db_block]
  set master [[ord::get_db] findMaster $buffer_master]
  if {$master eq "NULL"} {
    error "no buffer cell $buffer_master"
  }
  set nets {}
  set seen [dict create]
  foreach cell $stage_cells {
    set inst [sta::sta_to_db_inst $cell]
    foreach iterm [$inst getITerms] {
      if {[$iterm getIoType] eq "OUTPUT" && [$iterm getNet] ne "NULL"} {
        lappend nets [$iterm getNet]
      }
    }
  }
  # follow the buffers and inverters that mapping put on the trees
  set queue $nets
  set nets {}
  while {[llength $queue] > 0} {
    set net [lindex $queue 0]
    set queue [lrange $queue 1 end]
    if {[dict exists $seen [$net getName]]} continue
    dict set seen [$net getName] 1
    lappend nets $net
    foreach iterm [$net getITerms] {
      if {[$iterm getIoType] ne "INPUT"} continue
      set inst [$iterm getInst]
      if {[regexp {^(BUF|INV)} [[$inst getMaster] getName]]} {
        foreach out [$inst getITerms] {
          if {[$out getIoType] eq "OUTPUT" && [$out getNet] ne "NULL"} {
            lappend queue [$out getNet]
          }
        }
      }
    }
  }
  set inserted 0
  foreach net $nets {
    while 1 {
      set loads {}
      foreach iterm [$net getITerms] {
        if {[$iterm getIoType] eq "INPUT"} {
          lappend loads [list "[[$iterm getInst] getName]/[[$iterm getMTerm] getName]" $iterm]
        }
      }
      if {[llength $loads] <= $reset_fanout} break
      set loads [lsort -index 0 $loads]
      for {set first 0} {$first < [llength $loads]} {incr first $reset_fanout} {
        set name "reset_tree_[incr inserted]"
        set buffer [odb::dbInst_create $block $master $name]
        set leaf [odb::dbNet_create $block "${name}_net"]
        foreach load [lrange $loads $first [expr {$first + $reset_fanout - 1}]] {
          set iterm [lindex $load 1]
          $iterm disconnect
          $iterm connect $leaf
        }
        foreach iterm [$buffer getITerms] {
          if {[$iterm getIoType] eq "INPUT" && [[$iterm getMTerm] getSigType] eq "SIGNAL"} {
            $iterm connect $net
          } elseif {[$iterm getIoType] eq "OUTPUT"} {
            $iterm connect $leaf
          }
        }
      }
    }
  }
  return $inserted
}
