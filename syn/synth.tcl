# ============================================================================
# synth.tcl : flat Yosys synthesis of one unit to ASAP7 cells
# ============================================================================

yosys -import

# ============================================================================
# Settings
# ============================================================================

proc env_or {name default} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  return $default
}

set top          [env_or SYN_TOP     dacl_top]
set params       [env_or SYN_PARAMS  ""]
set use_macros   [env_or SYN_MACROS  1]
set out_dir      [env_or SYN_OUT     build/synth/$top]
set clock_period [env_or SYN_PERIOD  2222]
set units        [env_or SYN_UNITS   ""]
set flatten      [env_or SYN_FLATTEN 1]
set generic_only [env_or SYN_GENERIC 0]

set platform_dir $::env(FLOW_HOME)/platforms/asap7
set lib_dir      $platform_dir/lib/NLDM

set cell_libs [list \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]

set macro_names {
  fakeram7_64x256 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28
  fakeram7_128x64 fakeram7_256x32 fakeram7_256x34 fakeram7_256x256
  fakeram7_2048x39 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
}
set macro_libs [lmap macro $macro_names {string cat $lib_dir/$macro.lib}]

# Same exclusions as the platform uses in the layout flow
set dont_use {}
foreach pattern {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use -dont_use $pattern
}

set lib_args {}
foreach lib [concat $cell_libs $macro_libs] {
  lappend lib_args -liberty $lib
}

file mkdir $out_dir

# ============================================================================
# Read
# ============================================================================

# The macros are read from their Liberty views only, so that the behavioural
# models under rtl/asap7 never reach the netlist.
read_liberty -overwrite -setattr liberty_cell -lib {*}$cell_libs {*}$macro_libs

set slang_args [list -D SYNTHESIS --ignore-assertions --compat=vcs \
  -f rtl/dacl.f --top $top]
if {$use_macros} {
  lappend slang_args -D DACL_ASAP7_MACROS
}
if {!$flatten} {
  lappend slang_args --keep-hierarchy
}
foreach assignment $params {
  lappend slang_args -G $assignment
}
foreach macro [concat $macro_names $units] {
  lappend slang_args --blackboxed-module $macro
}
read_slang {*}$slang_args

# Drop initial values as the layout flow does, since reset sets every
# control flop
setattr -unset init

hierarchy -check -top $top

# With the units kept as black boxes, each unit is synthesized on its own
# with the parameter values of its instances, written here to one file per
# unit
if {$units ne ""} {
  foreach unit $units {
    close [open $out_dir/$unit.params w]
  }
  write_verilog -noattr $out_dir/elaborated.v
  set handle [open $out_dir/elaborated.v r]
  set netlist [read $handle]
  close $handle
  set pattern {\n  (dacl_\w+) #\(\n((?:    \.\w+\([^\n]*\),?\n)+)  \)}
  foreach {whole unit body} [regexp -all -inline $pattern $netlist] {
    set assignments {}
    # Local constants are listed too and are ignored by -G, but a wide one
    # (a signature table) is not a valid override, so only values of up to
    # 32 bits are passed, which covers every parameter of the units
    foreach {pair name width base digits} \
        [regexp -all -inline {\.(\w+)\((\d+)'([dh])([0-9a-f]+)\)} $body] {
      if {$width <= 32} {
        lappend assignments $name=[expr {$base eq "h" ? "0x$digits" : $digits}]
      }
    }
    set handle [open $out_dir/$unit.params w]
    puts $handle [join $assignments " "]
    close $handle
  }
}

# ============================================================================
# Generic synthesis
# ============================================================================

if {$flatten} {
  synth -top $top -flatten -noabc
} else {
  synth -top $top -noabc
}
chformal -remove
delete t:\$print
opt -purge

# Generic cells with their source lines, for finding where a unit's size goes
if {$generic_only} {
  write_json $out_dir/generic.json
  exit 0
}

# Name every flop after its register so that timing reports read in RTL terms
yosys rename -wire -suffix _reg t:\$_*DFF*

# ============================================================================
# Mapping
# ============================================================================

dfflibmap {*}$lib_args {*}$dont_use
opt
setundef -zero

set constraints $out_dir/abc.constr
set handle [open $constraints w]
puts $handle "set_driving_cell BUFx2_ASAP7_75t_R"
puts $handle "set_load 3.898"
close $handle

abc -script $::env(FLOW_HOME)/scripts/abc_speed.script {*}$lib_args {*}$dont_use \
  -constr $constraints -D $clock_period

splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L

# ============================================================================
# Reports and netlist
# ============================================================================

tee -o $out_dir/check.txt check -assert -mapped
tee -o $out_dir/stat.txt stat -top $top {*}$lib_args
write_verilog -noattr -noexpr -nohex -nodec $out_dir/$top.v

# Instances of black-box units keep their parameters, which the timer cannot
# read, so they are taken out of the netlist
if {$units ne ""} {
  set handle [open $out_dir/$top.v r]
  set netlist [read $handle]
  close $handle
  regsub -all {\n  (dacl_\w+) #\(\n(?:    \.\w+\([^\n]*\),?\n)+  \)} $netlist "\n  \\1" netlist
  set handle [open $out_dir/$top.v w]
  puts -nonewline $handle $netlist
  close $handle
}
