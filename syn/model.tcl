# =============================================================================
# model.tcl
# Timing model of one synthesized unit
# =============================================================================

foreach lib $::env(THB_LIBS) {
  read_liberty $lib
}
read_db $::env(THB_ODB)
read_sdc $::env(THB_SDC)

# Reset is one unbuffered net before placement, so only data paths are timed
set_false_path -from [get_ports rst_n]

write_timing_model -library_name $::env(THB_MODEL_NAME) \
  -cell_name [[ord::get_db_block] getName] $::env(THB_MODEL)
