// Compute stage watcher left out of the gate-level build, because it reads the update pipeline
// inside the RTL hierarchy. The sa_pair tests are not run on the netlist.
