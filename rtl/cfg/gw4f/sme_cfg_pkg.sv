// Build configuration: gw4 with tables of a few rows, for the proofs
package sme_cfg_pkg;

  localparam bit DualStack = 1'b0;
  localparam int unsigned AddrWidth = 32;

  // classifier tables
  localparam int unsigned BankRows = 4;
  localparam int unsigned NumPolicies = 8;

  // SA tables
  localparam int unsigned NumSas = 4;
  localparam int unsigned SadRows = 4;

endpackage
