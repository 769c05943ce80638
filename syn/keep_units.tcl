# Each unit keeps its own hierarchy, so that the report can give cells,
# area and slack per unit. Everything below a unit is still flattened into it.
foreach unit $::env(LST_SYNTH_UNITS) {
  setattr -mod -set keep_hierarchy 1 lst_${unit}\$*
}
