# Libraries of the slow and the fast corner
define_corners WC BC
foreach lib $::env(NTV_WC_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(NTV_BC_LIBS) {
  read_liberty -corner BC $lib
}

# Read the macros into both corners, because they have one view
foreach lib $::env(NTV_MACRO_LIBS) {
  read_liberty -corner WC $lib
  read_liberty -corner BC $lib
}
