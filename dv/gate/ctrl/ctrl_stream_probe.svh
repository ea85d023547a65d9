// Event stream probe left out of the gate-level build, because it forces and watches signals
// inside the RTL hierarchy. evq_event_stream is not run on the netlist.
