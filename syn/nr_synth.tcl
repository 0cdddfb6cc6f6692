# =============================================================================
# nr_synth.tcl
# Full-size ASAP7 synthesis and timing, unit by unit
# =============================================================================

yosys -import

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------

if {![info exists ::env(FLOW_HOME)]} {
  error "FLOW_HOME must name the OpenROAD flow directory"
}

# ABC hangs when TERM is unset or dumb and when TMPDIR is long
set ::env(TMPDIR) /tmp
if {![info exists ::env(TERM)] || $::env(TERM) in {"" dumb}} {
  set ::env(TERM) xterm
}

proc env_or {name default} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  return $default
}

# Reading the whole nr_top alone takes over 15 minutes on a shared machine, so
# each unit is synthesized as its own top with the same configuration.
# NR_SYNTH_TOPS can name nr_top or a subset of units.
set units {
  nr_cmd nr_ctx nr_sched nr_req nr_rtx nr_tmr
  nr_rsp nr_rdat nr_mpt nr_dma nr_cq nr_pkt
}
set tops      [env_or NR_SYNTH_TOPS $units]
set config    [env_or NR_SYNTH_CFG nr_pkg::NR_CFG_DEFAULT]
set out_dir   [env_or NR_SYNTH_OUT build/synth]
set period_ps 2500
set lib_dir   $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
file mkdir $out_dir

set std_libs [list \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib]
set seq_lib $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib

set macros {
  fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256 fakeram7_128x64
  fakeram7_256x34 fakeram7_256x32 fakeram7_64x28 fakeram7_64x25
  fakeram7_64x21 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
}
set macro_libs {}
foreach macro $macros {
  lappend macro_libs $lib_dir/$macro.lib
}

# Same cell restrictions as the layout flow
set dont_use {}
foreach pattern {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use -dont_use $pattern
}

set lib_args {}
foreach lib [concat $std_libs $macro_libs] {
  lappend lib_args -liberty $lib
}
set map_args {}
foreach lib $std_libs {
  lappend map_args -liberty $lib
}

set abc_constraint $out_dir/abc.constr
set handle [open $abc_constraint w]
puts $handle "set_driving_cell BUFx2_ASAP7_75t_R"
puts $handle "set_load 3.898"
close $handle

set summary [open $out_dir/summary.rpt w]
puts $summary [format "%-9s %9s %12s %12s %9s %12s %12s %12s" top cells "area (um2)" "wns (ps)" \
  failing "whs (ps)" "recovery" "removal"]
close $summary

# -----------------------------------------------------------------------------
# One top
# -----------------------------------------------------------------------------

proc synthesize {top} {
  global config out_dir period_ps std_libs seq_lib macros macro_libs
  global dont_use lib_args map_args abc_constraint units

  design -reset
  foreach lib [concat $std_libs $macro_libs] {
    read_liberty -lib $lib
  }

  # The behavioural macro models satisfy the front end only. Each macro is
  # then a liberty black box of the kit. The unroll limit is raised because
  # nr_sched compares every slot against every tracker entry in one loop,
  # which passes the default limit at full size.
  set slang_args [list -D SYNTHESIS -D NR_ASAP7 --top $top --ignore-assertions \
    --keep-hierarchy --unroll-limit=1000000 -G Cfg=$config \
    -f rtl/nr_top.f -f rtl/asap7_models.f]
  foreach macro $macros {
    lappend slang_args --blackboxed-module $macro
  }
  read_slang {*}$slang_args
  setattr -unset init
  hierarchy -check -top $top

  # Units stay separate modules inside nr_top so that each can be reported
  foreach unit $units {
    setattr -mod -set keep_hierarchy 1 $unit $unit\$*
  }

  # Generic synthesis
  synth -top $top -flatten -run :fine
  synth -top $top -noabc -run fine:check
  chformal -remove
  delete t:\$print
  renames -wire
  opt -purge

  # Cells handed to ABC, so a run that does not finish still shows its size
  tee -q -o $out_dir/$top.generic.rpt stat -top $top

  # Technology mapping
  techmap -map $::env(FLOW_HOME)/platforms/asap7/yoSys/cells_latch_R.v
  dfflibmap -liberty $seq_lib {*}$dont_use
  opt
  setundef -zero
  abc -script $::env(FLOW_HOME)/scripts/abc_speed.script {*}$map_args {*}$dont_use \
    -constr $abc_constraint -D $period_ps
  splitnets
  opt_clean -purge
  hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L

  # Netlist and area
  tee -o $out_dir/$top.check.rpt check -assert -mapped
  tee -q -o $out_dir/$top.area.rpt stat -top $top {*}$lib_args
  write_verilog -noattr -noexpr -nohex -nodec $out_dir/$top.v

  # For a hierarchical top the last count and area are the totals
  set handle [open $out_dir/$top.area.rpt r]
  set area_text [read $handle]
  close $handle
  set cells ""
  set area ""
  foreach {match value} [regexp -all -inline {\n\s+(\d+)\s+\S+\s+cells\n} $area_text] {
    set cells $value
  }
  foreach {match value} [regexp -all -inline {Chip area for (?:top )?module '[^']*':\s*([0-9.]+)} $area_text] {
    set area $value
  }

  # Slow-corner timing
  set ::env(NR_STA_NETLIST) $out_dir/$top.v
  set ::env(NR_STA_TOP)     $top
  set ::env(NR_STA_LIBS)    [concat $std_libs $macro_libs]
  set ::env(NR_STA_UNITS)   $units
  set ::env(NR_STA_OUT)     $out_dir
  exec sta -no_init -no_splash -exit syn/nr_sta.tcl >@ stdout 2>@ stderr

  set handle [open $out_dir/$top.timing.rpt r]
  set timing [read $handle]
  close $handle
  set wns ""
  set failing ""
  set whs ""
  set recovery ""
  set removal ""
  regexp {worst setup slack \(ps\)\s+(\S+)} $timing -> wns
  regexp {\nfailing endpoints\s+(\d+)} $timing -> failing
  regexp {worst hold slack \(ps\)\s+(\S+)} $timing -> whs
  regexp {worst recovery slack \(ps\)\s+(\S+)} $timing -> recovery
  regexp {worst removal slack \(ps\)\s+(\S+)} $timing -> removal

  set summary [open $out_dir/summary.rpt a]
  puts $summary [format "%-9s %9s %12s %12s %9s %12s %12s %12s" $top $cells $area $wns $failing \
    $whs $recovery $removal]
  close $summary
}

# -----------------------------------------------------------------------------
# All tops
# -----------------------------------------------------------------------------

foreach top $tops {
  synthesize $top
}
