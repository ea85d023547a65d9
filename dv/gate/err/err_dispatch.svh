// Error area left out of the gate-level build, because its tests reach into the RTL hierarchy
