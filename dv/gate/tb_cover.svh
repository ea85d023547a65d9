// Cover points left out of the gate-level build, because some sample signals inside the RTL hierarchy
