// Declarations of the tests of several uncorrectable words and of the bank scrubber

// One scrub pass at most, the 1 ms of the scrub target at 400 MHz
localparam int unsigned ScrubPassLimit = 400000;

// lookups of one key in each round of err_first_report
localparam int unsigned FirstReportLookups = 24;

// fillers of err_move_lookups, looked up while an add moves one of them
ref_policy_t move_fillers[$];
bit move_feed_stop = 1'b0;
