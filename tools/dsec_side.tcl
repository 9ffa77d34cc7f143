# ==============================================================================
# dsec_side.tcl : one side of the dsec proof, written as AIGER
# ==============================================================================
#
# Run by yosys -c with DSEC_SIDE set to rtl or netlist. DSEC_TOP names the
# unit, DSEC_OUT the AIGER file. The rtl side reads DSEC_FILES with the
# DSEC_DEFINES; the netlist side reads DSEC_NETLIST with the cell functions of
# the Liberty files in DSEC_LIBS.

set side $::env(DSEC_SIDE)
set top  $::env(DSEC_TOP)

# ------------------------------------------------------------------------------
# Design
# ------------------------------------------------------------------------------
if {$side eq "rtl"} {
  set defines {}
  foreach define $::env(DSEC_DEFINES) {
    lappend defines -D$define
  }
  yosys read_slang {*}$defines --top $top {*}$::env(DSEC_FILES)
  yosys hierarchy -top $top
  yosys proc
  yosys flatten -noscopeinfo
  yosys memory -nomap
  yosys memory_map
} elseif {$side eq "netlist"} {
  foreach lib $::env(DSEC_LIBS) {
    yosys read_liberty -ignore_miss_func $lib
  }
  # The ASAP7 flip-flops with a QN pin store the complement of D (next_state
  # "!D"). They start at one, so that both sides start with every register at
  # zero.
  yosys opt_clean
  yosys setundef -init -one {t:$_NOT_} {%co1:+[Y]} {%co1:+[D]} {t:$_DFF*} {t:$_DFFSR*} %u %i
  yosys read_verilog $::env(DSEC_NETLIST)
  yosys hierarchy -top $top
  # Fill, tap and decap cells have no function and no signal pin
  yosys delete {t:FILLER*} {t:TAPCELL*} {t:DECAP*}
  yosys flatten -noscopeinfo
} else {
  error "dsec_side: DSEC_SIDE must be rtl or netlist, not $side"
}

# ------------------------------------------------------------------------------
# Lowering to AIGER
# ------------------------------------------------------------------------------
# The asynchronous reset becomes a synchronous reset with the same output on
# both sides, and every register starts at zero. write_aiger refuses any cell
# left over that is not an AND, an inverter or a flip-flop.
yosys opt_clean
yosys async2sync
yosys techmap
yosys opt -fast
yosys dffunmap
yosys setundef -undriven -zero
yosys setundef -init -zero
yosys aigmap
yosys opt_clean
yosys stat
yosys write_aiger -zinit -symbols $::env(DSEC_OUT)
