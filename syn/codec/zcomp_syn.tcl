# =============================================================================
# zcomp_syn.tcl : Yosys synthesis of thb_zcomp for ASAP7
# =============================================================================

yosys -import

set out $::env(ZCOMP_OUT)
set libs [list \
  $out/lib/SEQ_RVT_SS_nldm_220123.lib \
  $out/lib/INVBUF_RVT_SS_nldm_220122.lib \
  $out/lib/SIMPLE_RVT_SS_nldm_211120.lib \
  $out/lib/AO_RVT_SS_nldm_211120.lib \
  $out/lib/OA_RVT_SS_nldm_211120.lib]

set files [list]
set handle [open rtl/codec.f r]
foreach line [split [read $handle] "\n"] {
  if {[string match "rtl/*.v" $line]} { lappend files $line }
}
close $handle

foreach lib $libs { read_liberty -lib $lib }
read_slang -I rtl --top thb_zcomp {*}$files

synth -flatten -top thb_zcomp
opt_clean -purge

set lib_args [list]
foreach lib $libs { lappend lib_args -liberty $lib }
dfflibmap -liberty [lindex $libs 0]
write_rtlil $out/thb_zcomp_premap.il

# The timing-driven ABC commands (&nf, stime, buffer, upsize) crash on these
# libraries in the installed ABC, so mapping uses the delay-aware map command.
abc -script "+strash;dch,-f;map,-D,2083;topo" {*}[lrange $lib_args 2 end]
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
opt_clean -purge

tee -o $out/stat.txt stat {*}$lib_args
write_verilog -noattr -noexpr $out/thb_zcomp_netlist.v
