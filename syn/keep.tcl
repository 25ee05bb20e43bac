# KEPT HIERARCHY
# With --keep-hierarchy the slang front end names each instance's module after
# its path (slc_slice$slc_top_slc8.u_top.g_slice[0].u_slice), so the kept units
# are matched by that prefix.
foreach unit $::env(SLC_KEEP_MODULES) {
  select -assert-min 1 "$unit\$*"
  setattr -mod -set keep_hierarchy 1 "$unit\$*"
}
