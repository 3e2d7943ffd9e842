# ============================================================================
# lq_equiv.tcl : RTL or netlist to AIGER for the equivalence check
# ============================================================================

set top      $::env(EQUIV_TOP)
set source   $::env(EQUIV_SOURCE)
set rtl_root $::env(EQUIV_RTL_ROOT)
set lanes    $::env(EQUIV_LANES)
set aiger    $::env(EQUIV_AIGER)
set here     [file dirname [file normalize [info script]]]
set include  $rtl_root/rtl/include

# ----------------------------------------------------------------------------
# Design under check
# ----------------------------------------------------------------------------
if {$source eq "rtl"} {
    set files {}
    set list [open $rtl_root/rtl/$top.f]
    foreach line [split [read $list] "\n"] {
        set line [string trim $line]
        if {$line eq "" || [string match "+incdir+*" $line]} {
            continue
        }
        lappend files $rtl_root/$line
    }
    close $list

    yosys read_verilog -I$include {*}$files
    yosys hierarchy -check -top $top -chparam LANES $lanes
    yosys proc
    yosys flatten
    yosys memory
    yosys opt_clean
} else {
    foreach lib [split $::env(EQUIV_LIBERTY) " "] {
        yosys read_liberty -ignore_miss_func $lib
    }
    yosys read_verilog $source
    yosys hierarchy -check -top $top

    # Physical-only cells carry no function
    yosys delete {t:TAPCELL*} {t:FILLER*} {t:DECAP*}

    # Only flops that store the inverse of D are expected
    yosys select -assert-none {t:DFF*} {t:ASYNC_DFF*} {t:SDF*} {t:DHL*} \
        {t:DLL*} {t:ICG*} %u %u %u %u %u {t:DFFHQNx*} {t:DFFASRHQNx*} %u %d
    yosys flatten
    yosys opt_clean
}
yosys rename -top lq_equiv_dut

# ----------------------------------------------------------------------------
# Reset wrapper
# ----------------------------------------------------------------------------
yosys read_verilog -I$include $here/lq_equiv_wrap.v
yosys hierarchy -check -top lq_equiv_wrap -chparam LANES $lanes
yosys proc
yosys flatten
yosys opt_clean

# ----------------------------------------------------------------------------
# And-inverter graph
# ----------------------------------------------------------------------------
# Every register starts as if a zero had been clocked in. The library flops
# hold the inverse of D, so their state starts at one.
if {$source eq "rtl"} {
    yosys setundef -init -zero
} else {
    yosys setundef -init -one
}
yosys async2sync
yosys techmap
yosys opt -fast -keepdc -nodffe -nosdff
yosys dffunmap
yosys setundef -zero
yosys aigmap
yosys opt_clean
yosys stat
yosys write_aiger -symbols -map $aiger.map $aiger
