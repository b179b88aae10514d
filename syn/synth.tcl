# =============================================================================
# synth.tcl : Yosys synthesis to sg13g2 cells and SRAM macros
# =============================================================================

yosys -import

# -----------------------------------------------------------------------------
# Inputs
# -----------------------------------------------------------------------------
set rtl_f    $::env(RTL_F)
set out_dir  $::env(SYN_DIR)
set period   $::env(CLK_PERIOD_PS)
set params   {}
foreach assignment $::env(PARAMS) {
  lappend params -G $assignment
}

set kit      $::env(PDK_ROOT)/ihp-sg13g2/libs.ref
set std_lib  $kit/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
set ram_libs [lsort [glob $kit/sg13g2_sram/lib/RM_IHPSG13_*_slow_1p08V_125C.lib]]
set dont_use {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2}

# Delay mapping, then buffering of every high-fanout net (flop outputs
# included) and gate sizing, as no placement step follows to repair them.
# Structural choices and fraiging are left out because they take far too
# long on fj_trie_cache.
set abc_script [join {
  +strash &get,-n &nf,{D} &put buffer,-p topo upsize,-T,120,{D} dnsize,-T,60,{D}
} \;]

set dont_use_args {}
foreach cell $dont_use {
  lappend dont_use_args -dont_use $cell
}

# -----------------------------------------------------------------------------
# Elaboration
# -----------------------------------------------------------------------------
# The macros are read first as black boxes, so the tiling modules bind to them.
foreach lib $ram_libs {
  read_liberty -lib $lib
}

read_slang -f $rtl_f syn/fj_ram_macro_sp.sv syn/fj_ram_macro_1r1w.sv \
  --top fj_cpr_top {*}$params -D SYNTHESIS -D FJ_SRAM_MACRO --keep-hierarchy
hierarchy -check -top fj_cpr_top

# Units and their direct children stay separate modules, so that timing can be
# reported per unit. Everything below them is flattened, and so are the
# cluster modules that only wire the units together.
set clusters {u_undo u_control u_write u_mram}
tee -q -o $out_dir/modules.txt ls
set fh [open $out_dir/modules.txt]
set lines [lrange [split [string trim [read $fh]] \n] 1 end]
close $fh
foreach line $lines {
  set module [string trim $line]
  set instance_path [lindex [split $module \$] end]
  set units [lsearch -all -inline -glob [split $instance_path .] u_*]
  foreach cluster $clusters {
    set units [lsearch -all -inline -not -exact $units $cluster]
  }
  set levels [llength $units]
  if {[string first \$ $module] > 0 && $levels >= 1 && $levels <= 2} {
    setattr -mod -set keep_hierarchy 1 [string map {[ \\[ ] \\]} $module]
  }
}

# -----------------------------------------------------------------------------
# Generic synthesis
# -----------------------------------------------------------------------------
# FSM extraction is off because it unrolls wide counters into huge tables
synth -top fj_cpr_top -flatten -nofsm -run :fine

# Arrays left at this point become flops, so none may exceed 4,096 bits
tee -q -o $out_dir/memories.txt select -list t:\$mem_v2
set fh [open $out_dir/memories.txt]
set mem_cells [split [string trim [read $fh]] \n]
close $fh
foreach path $mem_cells {
  if {$path eq ""} continue
  set split_at [string first / $path]
  set module   [string range $path 0 [expr {$split_at - 1}]]
  set cell     [string range $path [expr {$split_at + 1}] end]
  set bits     [expr {[rtlil::get_param -uint $module $cell SIZE] *
                      [rtlil::get_param -uint $module $cell WIDTH]}]
  if {$bits > 4096} {
    error "array $cell has $bits bits and no SRAM macro"
  }
}

synth -top fj_cpr_top -flatten -nofsm -noabc -run fine:

# -----------------------------------------------------------------------------
# Technology mapping
# -----------------------------------------------------------------------------
dfflibmap -liberty $std_lib {*}$dont_use_args
opt -undriven -purge
abc -liberty $std_lib -D $period {*}$dont_use_args -script $abc_script
opt_clean -purge

hilomap -singleton -hicell sg13g2_tiehi L_HI -locell sg13g2_tielo L_LO
setundef -zero
splitnets -ports
opt_clean -purge

# -----------------------------------------------------------------------------
# Results
# -----------------------------------------------------------------------------
check
set stat_args [list -liberty $std_lib]
foreach lib $ram_libs {
  lappend stat_args -liberty $lib
}
tee -o $out_dir/stat.txt stat {*}$stat_args
tee -o $out_dir/stat.json stat -json {*}$stat_args
write_verilog -noattr -noexpr -nohex -nodec $out_dir/fj_cpr_top.v
